Scoter-SM microarchitecture
===========================

These notes give the contracts between the units of the core. The ports of every unit are
fixed by ``sct_core``, and the transfer types are in ``sct_pkg``. What the core shows at its
ports is in the interface specification.

Warp slots and IDs
------------------

Core-wide warp slot ``w`` (``warp_id_t``) lives in partition ``part_of(w)`` at local index
``local_of(w)`` (``lwarp_id_t``). Shared units (dispatch, fetch, LSU, L1D) use the core-wide
slot. Interfaces that belong to one partition carry the local index.

Launch and abort (``sct_warp_ctl_if``)
--------------------------------------

- ``init_valid`` is a one-cycle strobe per warp, with the entry PC, the launch mask, R and the
  base register granule. Every unit that keeps per-warp state resets it for that slot in the
  same cycle: fetch empties the warp's buffer and waits for the first redirect, convergence
  sets every launched thread ready at the PC and sends the first redirect itself, the scheduler
  clears scoreboard, holds, memory sequence counts, replay entries and fcsr, the LSU clears the
  warp's oldest-unaccepted count, wait record and hold, and the collector clears the warp's
  written bits and records the base granule.
- Dispatch drives every launch field from registers. It looks up the next warp's slot and base
  granule in its placement list and forms the warp's mask a cycle ahead, so the warps of a CTA
  are still initialized in consecutive cycles, the first one in the cycle after the commit.
- ``init_onehot`` repeats ``init_warp`` as one bit per core-wide slot and is zero while
  ``init_valid`` is low. The scheduler's issue logic reads only that bit, which keeps the slot
  compare off its issue path. Both the dispatch and the scheduler checkers compare it with
  ``init_warp``.
- ``abort[w]`` rises when the warp's CTA takes its first trap and stays high until the slot is
  launched again. While it is high the scheduler issues nothing for the warp, drops every replay
  entry of the warp, and fetch stops fetching it. Instructions already past issue go on to the
  LSU. Those that are accepted finish normally, and those that are refused are dropped.
- Dropped replay entries are announced to the LSU on ``drop[l][m]``, which names each entry of
  warp l dropped in that cycle by its number modulo 4. Their remaining lanes are never replayed, and the LSU sends each
  instruction's final writeback once the lines it has already accepted are done. The
  instruction therefore retires once, and only after nothing of it can still write a register.
- Every unit reports a trap found after issue in the cycle in which the trapping instruction
  retires, and the scheduler reports a trap found before issue in place of its issue. Dispatch
  frees a CTA only after every warp has been seen idle in three consecutive cycles, and for a
  trap at least three cycles after abort rises.
- Dispatch frees a CTA only when every one of its warps is idle (``warp_idle_o`` of its
  scheduler: nothing issued and not retired, no replay entry) and, for a completion, finished.

Fetch to scheduler (``sct_ibuf_if``)
------------------------------------

- Fetch has three stages (pick, tag and data read, decode) and then writes the buffer. It keeps
  one packet in flight per warp. Tag lookups wait while a refill beat writes the single-port
  data RAM. A refill's victim way is invalidated when the refill is allocated, and a way being
  refilled is never chosen.
- Only the warps that waited on an errored refill get a fetch-fault entry. The line is not
  installed, so a later fetch refills it again.

- ``head_valid[l]`` and ``head[l]`` show the oldest buffered instruction of local warp ``l``
  with its PC and the group mask it was fetched under. ``pop`` for ``pop_warp`` removes it at
  the clock edge; the next entry is visible in the next cycle.
- Decode fills the micro-op. Register checks against R are done in decode: an instruction that
  fails one carries ``trap`` and is still buffered. Fetch halts a warp after any instruction
  with ``ctrl`` set (branches, jumps, ``cb.add``, ``cb.wait``, ``yield``, ``exit``,
  ``bar.sync``, ECALL, EBREAK and every trapping instruction) and drops the rest of its
  packet. It fetches the warp again only after a redirect.
- FENCE and CSR instructions have ``serial`` set. The scheduler issues them only into an empty
  warp and issues nothing more for the warp until they retire.

Convergence (``sct_branch_if``, ``sct_redirect_if``, ``sct_cta_if``)
--------------------------------------------------------------------

- The ALU sends one ``sct_branch_if`` transfer for every instruction with ``ctrl`` set that it
  executes (not for trapping ones, which never issue): ``mask`` is the group, ``taken`` the lanes
  whose branch is taken (the whole group for JAL and JALR), ``target`` the per-lane target of a
  taken lane. The fall-through PC is ``pc + 4``. ``barrier`` carries b of ``cb.add`` and
  ``cb.wait``. The ALU holds the transfer until ``ready``.
- Convergence answers each transfer, and each release of a blocked group, with exactly one
  redirect (warp, PC, group) when the warp has a group to run. Launch gives the first redirect.
  A warp with nothing to run gets no redirect until a barrier release or yield makes a group.
- Convergence keeps each warp's per-thread PCs in one RAM row. A thread's stored PC is valid
  whenever it is outside the group. A transfer is registered and resolved in the next cycle; a
  uniform one is redirected 3 cycles after acceptance, and one that dissolves the group after
  about 7 (row read, three-stage lowest-PC search, row write-back). ``ready`` drops for one cycle
  after each accepted transfer.
- While a transfer is held, only its own resolve or a launch of its warp can change the warp's
  group, exited and blocked masks, barriers and backward count. The checks and masks that the
  resolve needs are therefore formed from them at acceptance and held with the transfer. Of the
  live warp state the resolve reads only whether the warp has ready or yielded threads, through a
  decoded warp index.
- The yield limit is compared when a backward transfer resolves. The count saturates at 65535.
- A barrier release that lands during a warp's search restarts the search. A launch discards the
  warp's held transfer, search and pending redirect.
- Exits are reported to dispatch as ``exit_count`` threads; ``finish_valid`` once per warp when
  its whole launch mask has exited. ``bar.sync`` reports its group's thread count as
  ``bar_count``; dispatch raises ``bar_release[l]`` for every warp of the CTA in the partition
  when the barrier is complete.

Issue and register access (``sct_issue_if``, ``sct_pipe_if``, ``sct_wb_if``, ``sct_retire_if``)
----------------------------------------------------------------------------------------------------------

- The scheduler registers its issue and trap outputs, one cycle after the decision, and pops
  the buffer in the decision cycle. A trapping head waits until its warp has nothing in flight
  and is then reported, so traps found before issue are precise. ``bar.sync`` also waits for an
  empty warp.
- The scheduler chooses a free collector unit (it tracks them itself: a unit is busy from issue
  until its ``collected`` strobe) and issues the instruction with its group mask (for a replay,
  the lanes still to do, with ``replay`` set), PC, the warp's fcsr and, for a memory
  instruction, its sequence number ``seq``. The collector accepts every
  issue.
- A divide (DIV, DIVU, REM, REMU) also needs a divide credit. The scheduler keeps one count per
  partition of the divides it has issued that the divider has not yet started, and issues a
  divide only while the count is below two, the depth of the divide queue. The rules of the
  count are given with the integer pipe.
- A divide without its credit is not a candidate, so the pick goes to the other warps by the
  usual rules. In greedy-then-oldest mode a greedy warp held on a divide loses its claim to the
  warp picked instead. The held warp counts as ready and passed over, so it takes part in the
  starvation priority (a warp passed over by 32 issues goes first once it is a candidate).
- Credits are granted in turn. A warp whose head is a divide that is ready apart from its credit
  or its turn is marked as waiting, with one bit per warp (a head that traps is never marked).
  While any warp is marked, only the first marked warp at or after a rotating pointer can take a
  credit. Any divide that issues moves the pointer to the next warp after its own and clears its
  warp's mark. An abort or a launch of the slot also clears the mark. A marked warp therefore
  waits for at most 15 divides of other warps (7 in the Small build).
- One bank read serves every collector operand that waits for the same bank row, so a register
  read by several operands or units costs one access.
- The collector reads rs1, rs2 and rs3 into a, b and c (zero for a source that is not read, x0,
  or an unwritten register). A unit is complete from the cycle after the bank has read the row
  of its last waiting operand, whether by the unit's own read or by a read that serves the same
  row for another unit. A unit writes every row it is served into its operand registers in the
  cycle the row leaves the bank, whether or not it moves in that cycle, so a unit held by a full
  staging register, a lost move pick or the order of its warp moves later from its own
  registers. It moves into the staging register of its pipe when that is empty or sends its last beat in the
  same cycle, strobes ``collected`` for the unit, and presents the instruction to the pipe as
  beat 0 (lanes 0 to 15) then beat 1 (lanes 16 to 31), each a valid-ready transfer. The LSU and
  the matrix pipe are the exceptions and take all 32 lanes in one transfer (see below). Pipes
  apply ``imm`` and ``use_imm`` themselves.
- The staging register keeps the lanes of the beat on offer and the upper lanes apart. Taking
  beat 0 shifts the upper lanes down, so a, b and c leave straight from registers, with no
  select on the beat in front of the pipe.
- The staging register also sends ``route``, the operand routing of the FMA pipe's binary32
  datapath (see the FMA pipe), decoded from ``func`` when the instruction enters the register.
  It holds through both beats like the rest of the instruction, and the other pipes ignore it.
  We decode it a cycle early because the path from the staging register into the FMA
  multiplier has the least slack of the pipe.
- Register n of local warp l (n = 32 fp + number) sits in bank (n + l) mod 4, at row 2g + fp,
  where g is the warp's base granule plus the upper three bits of the number. A row therefore
  holds one register of one warp.
- An operand waits for its bank from the cycle after its issue until the cycle in which the bank
  reads its row, and its data leaves the bank in the next cycle. Sources that are zero never
  wait. A unit takes data from all four banks in the same cycle, so its operands in different
  banks do not wait on each other.
- A complete unit can move in the cycle in which its last data leaves the banks. The staging
  register then takes that data straight from the bank outputs and the rest from the unit. A
  unit whose last read is granted in cycle t strobes ``collected`` in cycle t + 1 at the
  earliest, and the scheduler can choose it again in cycle t + 2. We free the unit this way
  rather than by an early signal to the scheduler because a full staging register can still
  hold a complete unit, and because the move arbitration stays out of the issue decision.
- A writeback that writes a register takes its bank for one cycle, or for two when it writes
  part of a row that was written before (the row is read, merged and written). Every per-line
  LSU writeback takes the bank again. A bank reads no operand in a cycle in which a writeback
  asks for it or a merge holds it, and reads one in every other cycle in which an operand
  waits for it.
- Every bank picks its read among twelve slots, slot 3c + o for operand o (0, 1, 2 for rs1,
  rs2, rs3) of collector unit c. The pick is the lowest waiting slot above the slot picked
  last, or the lowest waiting slot when none is above, and after reset the lowest waiting slot.
  Only the picked slot moves the turn, not the other slots that its read serves. An operand
  that waits is therefore read after at most 11 reads of other rows of its bank, one for each
  other slot. The bound counts reads, not cycles. Writebacks have no limit of their own, so a
  stream of writebacks to one bank holds off its reads for as long as the stream lasts.
- Every staging register takes a complete unit of its pipe in every cycle in which it is free
  and one waits. The pick is the lowest complete unit above the unit moved last, or the lowest
  complete unit when none is above, and after reset the lowest. A complete unit is therefore
  moved after at most 3 moves of other units into the same staging register. The bound counts
  moves, so the cycles in which the pipe keeps its staging register full come on top.
- The LSU staging register is the exception to the pick rule. An LSU unit takes part in the pick
  only if no other unit holds an older memory instruction of the same warp (by the sequence
  number, see Memory instructions), so a warp's memory instructions enter the LSU in issue
  order. A unit held back this way does not move the turn.
- The other picks do not follow issue order, so a younger instruction of a warp can reach its
  pipe before an older one. This is safe because the scoreboard orders register use, memory
  instructions are ordered as above, FENCE and CSR instructions are issued alone, and fetch
  halts a warp after a control instruction.
- A pipe returns one ``sct_wb_if`` transfer with ``last`` set per instruction, with all 32 lanes
  joined; the LSU may send several per-line writebacks first, each with ``last`` clear. An
  instruction without a register result (``rd_we`` clear, or rd = x0) still sends one transfer
  with ``last`` set, which is its retirement. ``rclass`` tells the scheduler's memory holds what
  retired. ``fflags`` is ORed over the active lanes; CSR instructions send the new fcsr with
  ``fcsr_we``.
- ``whole`` writebacks may widen their mask over lanes that are exited or not launched. Per-line
  load writebacks never widen.
- The collector reports each ``last`` writeback on ``sct_retire_if`` in the cycle its bank write
  is done (or at once when nothing is written). The scheduler frees the scoreboard entry, applies
  fflags and fcsr and updates its memory holds there.

Integer pipe (``sct_alu``)
--------------------------

Each partition has one ALU of 16 lanes. It accepts one beat a cycle, so a warp takes two
cycles. The single-cycle functions, the branch compare and the ID reads are done at the input,
the multiply takes three stages, and vote, ballot and shuffle work on the joined warp after the
third stage. A join register gathers the two halves, and one output register holds the
finished warp until its writeback, and for a control instruction its branch transfer, are
taken. Results of the main pipe leave in issue order.

Divides (DIV, DIVU, REM, REMU) leave the main pipe at the input and go to a divider of their
own, which runs all 32 lanes of one warp at once, one quotient bit a cycle. A divide takes
about 36 cycles in the divider.

- Every divide goes through the divide queue and the divider, whatever its rd (x0 included)
  and divisor. A divide's two beats are written into a queue of two entries. Beat 0 claims an
  entry, and the divider can start the entry only after beat 1 is written. The divider starts
  the oldest queued divide when it is free, so divides finish in the order they were accepted.
- In the cycle the divider starts a divide, which is the cycle that frees its queue entry, the
  ALU strobes ``div_start`` (modport ``alu`` of ``sct_issue_if``). The strobe is not registered
  and comes exactly once per divide.
- Up to three divides can be outstanding in a partition: one in the divider and two queued. The
  divide credit at issue keeps at most two divides between issue and their start, so a divide
  that reaches the ALU input always finds a queue entry free. Divide beats go to the queue
  whether or not the main pipe is held, so a divide never waits at the ALU input.
- The divides that are counted are those in the issue register, a collector unit, the ALU
  staging register, the ALU input and the queue. The count rises in the decision cycle of a
  divide and falls by one on each ``div_start``. Both can happen in one cycle. The decision reads
  the registered count, so a credit returned in the decision cycle is used from the next cycle.
- Nothing drops an instruction after issue, so every counted divide reaches the divider and
  returns its credit. A divide that traps before issue (a register outside R) is reported at
  issue and takes no credit. Abort is sampled in the decision cycle only and never cancels the
  issue register, so a divide decided before abort rises is issued and counted. An abort lets
  the warp's issued divides finish, and these return their credits. A launch leaves the count
  alone, because a slot is launched again only when its warp is idle. Reset clears the count,
  the marks, the pointer, the queue and the divider together, since the scheduler and the ALU
  share the core's reset.
- One warp alone can keep three divides outstanding, because its scoreboard allows six
  independent divides. Its third divide waits at issue until the first is started, a few cycles
  after its issue, and its fourth until the divider has finished the first, about 36 cycles.
  Meanwhile the other warps keep the ALU, the FMA pipe and memory busy. The two credits keep the
  divider busy as long as a divide reaches the queue less than about 36 cycles after its issue.
- The divider and the main pipe share the output register. A finished divide takes it ahead of
  the main pipe, which holds in its join register for that cycle. The main pipe therefore
  loses at most one writeback slot per divide.
- The results of one warp can leave out of issue order: a divide retires after ALU
  instructions of the same warp that were issued after it. This is safe because the scoreboard
  holds every reader and writer of a pending destination. Control instructions never go to the
  divider, so branch transfers keep their order.
- ``ALU_BUSY`` counts the cycles in which the ALU accepts a beat, into the main pipe or into
  the divide queue. The cycles in which the divider iterates are not counted, so a cycle in
  which a divide runs and a main-pipe beat is accepted counts once.

Floating-point pipe (``sct_fma``)
---------------------------------

Each partition has one FMA pipe of 16 lanes, which takes a warp in two beats and holds five
stages. The whole pipe holds while its joined result waits for the register file. Each lane has
one binary32 datapath and two 16-bit datapaths (``sct_fma_half``), one per element, which run in
the same five stages side by side. A packed instruction therefore keeps the rate of one warp
every two cycles, 32 element operations per cycle, and writes one row like a binary32
instruction. The scheduler, the collector and the writeback do not see a difference.

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - binary32 datapath
     - 16-bit datapaths
   * - 1
     - unpack, partial products, alignment amount, one-stage results
     - unpack either format to an 11-bit significand and a signed exponent, 11 x 11 multiply,
       alignment amount, special cases, sign injection, minimum, maximum and compares
   * - 2
     - align the addend, carry-save sum, low part of the add
     - align the addend, add and subtract both ways, choose by the carry
   * - 3
     - carry-select add of the upper parts
     - leading-zero count
   * - 4
     - normalize
     - normalize, limited at the format's minimum exponent
   * - 5
     - round, select the result
     - round at 11 or 8 bits, select the result, widen for fcvt.s.h2 and fcvt.s.bf2 (with a
       10-bit leading-zero count and shift of its own for FP16 subnormals)

The binary32 datapath takes its multiplier and addend inputs through AND-OR selects driven by
``route`` and does not decode ``func`` for them. Every bit of ``route`` that the table does not
name is clear.

.. list-table:: Operand routing of the binary32 datapath
   :header-rows: 1

   * - Functions
     - ``route`` bits set
     - Multiplier
     - Addend
   * - fmadd, fmsub, fnmsub, fnmadd
     - ``mul_a``, ``mul_b``, ``add_c``
     - rs1 x rs2
     - rs3
   * - fadd, fsub
     - ``mul_a``, ``mul_one``, ``add_b``
     - rs1 x 1.0
     - rs2
   * - fmul
     - ``mul_a``, ``mul_b``
     - rs1 x rs2
     - zero
   * - every other function, the packed ones included
     - ``add_a``
     - zero
     - rs1

Notes on the 16-bit datapaths:

- The exponent path is 12 bits wide, enough for BF16 products and their alignment. BF16
  significands are placed in the upper 8 bits of the 11-bit significand, so the multiplier,
  adder and normalizer are shared by both formats and only the rounding position differs.
- fcvt.h2.s and fcvt.bf2.s place the 24-bit binary32 significand in the sum field at stage 2 and
  skip the adder, so the conversion is rounded by the same normalizer and rounder.
- For fcvt.s.h2 and fcvt.s.bf2 both datapaths receive element k of rs1, so that their flags
  agree, and carry it unchanged to stage 5. There it is widened to binary32, and the lane takes
  the widened value of element 0.
- The micro-op carries the format in ``imm[0]`` and, for the widening conversions, k in
  ``imm[1]``. Packed functions have bit 5 of ``func`` set.
- The lane selects the binary32 result or the two elements (or the compare bits) after stage 5,
  and ORs the flags of the two elements.
- The 16-bit datapaths take their operands and function through AND gates that only packed
  instructions open. This keeps their load off the operand inputs of the binary32 multiplier,
  whose first stage has the least slack of the pipe.

Special function unit (``sct_sfu``)
-----------------------------------

Each partition has one SFU of four lanes. It takes an instruction's two beats into an input
buffer and works through the warp in groups of four lanes, one group a cycle. The results are
gathered in a warp-wide result register, and every instruction sends one writeback.

- Only the groups that hold an active lane are issued, in increasing order, and group 7 is
  always issued last because it closes the instruction. Groups 0 to 3 can issue before beat 1
  arrives.
- The approximate functions run in a pipeline of 16 stages in each lane, which takes a new group
  every cycle. A group's result is written into the result register 16 cycles after the group
  issues. An instruction whose only active group is group 7 therefore offers its writeback 18
  cycles after its beat 1 is accepted, and one with all 32 lanes active 24 cycles after.
- Divide and square root use four recurrence units, one per lane, which start together on one
  group and keep it until all four are done. Each unit retires two SRT radix-2 digits a cycle
  on a carry-save remainder, so no carry chain lies in the recurrence. A unit spends one cycle
  on setup, 13 on the recurrence, one on the sign of the final remainder, which corrects the
  root and gives the sticky bit, and one on rounding. Such a group issues only when the
  approximate pipeline and the units are empty, so results are written in issue order.
- A queue of four entries holds each instruction from the issue of its last group until its
  writeback. The last group waits while the queue is full, and writebacks leave in order.
- The scheduler lets at most two collector units hold SFU instructions at once.
- Every instruction reaches the SFU with at least one active lane. Its mask is the group of a
  convergence redirect, which is never empty, and only memory instructions are replayed with
  part of their lanes. The SFU picks its first group on this assumption.

Matrix pipe (``sct_mma``)
-------------------------

Each partition has one matrix pipe with 16 dot-product units. An instruction is computed in two
beats: outputs 0 to 15 (rows 0 and 1 of the 4 x 8 result tile) in the first, outputs 16 to 31
(rows 2 and 3) in the second. Unit u computes output u in beat 0 and output u + 16 in beat 1,
so it keeps column u mod 8 of B in both beats and changes only its row of A and its word of C.
Each unit does eight multiply-adds a cycle, 128 per cycle for the pipe.

The collector feeds the pipe like the others, with three changes:

- a staging register that holds rs1, rs2 and rs3 whole (3 x 1,024 bits), because every output
  needs a whole row of A and a whole column of B, and no beat split of the lanes applies;
- a fifth pipe on the collector's crossbar, selected by ``PIPE_MMA``;
- a fifth writeback source per partition, which sends one whole row like the FMA pipe.

The scheduler gives the matrix pipe no cap on collector units, as for the FMA pipe. It takes an
instruction every other cycle like the FMA pipe and never waits on memory. Its only stall is the
bank turn of its own writeback, so it is not a slow pipe that could hold units away from the
FMA. A cap of three units lowers the busy share of ``mma_peak`` by about two points. The dynamic
rounding mode is checked at issue as for the FMA pipe. Matrix writebacks use the collector's
fifth writeback port and the fifth slot of ``sct_retire_if``, and the pipe's trap report is a
further trap source of dispatch in its partition, like the ALU's.

The staging register presents the instruction on ``sct_mma_if`` and keeps it until
``pipe.ready``. The pipe reads the rows straight from it in both beats and raises ``ready`` in
the second, so the pipe holds no copy of its sources. ``ready`` is never high in two cycles in a
row, and an instruction is accepted at most every other cycle.

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Registered at its end
   * - 1
     - select the row of A and the word of C for the beat, unpack either format to an 11-bit
       significand and an exponent, eight 11 x 11 multiplies, product exponents and the larger
       exponent of each pair of products, special cases
     - eight 22-bit products with sign and alignment exponent, the four pair maxima, C unpacked,
       the special result
   * - 2
     - largest alignment exponent E of the nonzero addends from the pair maxima and C, shift
       amount E - x of each addend
     - shift amounts (saturated at 28), E
   * - 3
     - align the nine addends to the grid 2^(E-27), truncation sticky, invert the negative
       ones, carry-save tree
     - sum and carry vectors (33 bits), sticky
   * - 4
     - carry-propagate add, absolute value
     - 32-bit magnitude, sign
   * - 5
     - leading-zero count, normalize or denormalize
     - 32-bit window with the result's LSB at bit 8, exponent field, round sticky
   * - 6
     - round in the mode, tininess, overflow by mode, select the special result
     - result word and flags of the unit

A unit's beat-0 result waits in a join register while beat 1 passes stage 6, and the two halves
leave as one writeback.

Datapath
~~~~~~~~

- FP16 and BF16 elements are unpacked to an 11-bit significand (BF16 in its upper 8 bits) and
  an unbiased exponent, a subnormal taking the format's minimum exponent (-14 or -126). The
  multiplier and the rest of the datapath are shared by both formats, because a BF16 significand
  placed this way has the same weight as an FP16 one.
- A product is exact in 22 bits, with bit 21 at weight 2^x and x = ea + eb + 1. C keeps its
  24-bit significand, with bit 23 at weight 2^x and x its own exponent (-126 when subnormal).
  Alignment exponents run from -251 to 255 and are held with a bias of 256 in 9 bits. A zero
  addend takes exponent 0 after the bias, so it never sets E.
- Each addend is placed in a 28-bit field with its bit at weight 2^x in bit 27 (a product
  shifted left by 6, C by 4), and shifted right by E - x. Bits that fall off the field set the
  truncation sticky. A field is then exact down to 2^(E-27), 24 bits of the largest addend and
  four more.
- Negative addends are inverted, and their count (0 to 9) enters the tree as a tenth addend to
  complete the two's complement. Nine fields below 2^28 sum below 2^32, so the sum and carry
  vectors are 33 bits wide. The tree is five levels of 3:2 compressors (10, 7, 5, 4, 3, 2).
- The sum's magnitude is normalized so that bit 31 holds the leading one, unless that would put
  the result below 2^-126. The left shift is then limited to E + 130, which places the
  binary32 LSB of a subnormal (2^-149) at bit 8. When E + 130 is negative the magnitude is
  shifted right by its size instead, and the bits shifted out join the round sticky.
- Rounding takes bit 7 as the guard and bits 6 to 0 and the round sticky as the sticky. The
  truncation sticky does not enter the rounding. It only raises NX.
- The exponent field and the 24-bit significand are added as one word, so a carry from the
  rounding moves a subnormal into the normal range and a normal result into the next binade.
  A field of 255 or more is an overflow and gives infinity or the largest finite value by mode.
- Tininess is detected after rounding. A result below 2^-126 before rounding is not tiny only
  when it lies in [2^-127, 2^-126) and rounding it to 24 bits with an unbounded exponent gives
  2^-126. Stage 6 makes that second rounding decision one bit lower in the window.
- NX is raised by an inexact rounding or a set truncation sticky, OF with NX on overflow, and
  UF when the result is tiny and NX is raised. A sum that cancels to zero gives +0 (-0 in
  round-down) and raises NX only if the truncation sticky is set. We do not take such a zero
  as tiny, so it never raises UF.

Special cases
~~~~~~~~~~~~~

Stage 1 classifies the 17 inputs of each output (eight elements of A, eight of B and C) and
carries one special result to stage 6, where it replaces the rounded one with no NX, UF or OF:

- the canonical NaN 0x7FC00000 when any input is a NaN, a product is infinity times zero, or
  the infinite products and C hold both signs;
- NV with it for a signaling NaN input, infinity times zero, or infinities of both signs;
- otherwise the infinity of the infinite products and C, when there is one;
- otherwise, when every addend is zero, -0 if every zero addend is negative or the mode is
  round-down and one of them is, and +0 if not.

A product's sign is the XOR of its inputs' signs, and so is the sign of a zero product.

Flow control
~~~~~~~~~~~~

A whole-pipe hold is used, as in the FMA pipe. Every stage advances unless a writeback is
offered and ``wb.ready`` is low, so a held writeback holds the six stages, the join register and
the beat in progress, and results leave in issue order. A beat enters stage 1 when
``pipe.valid`` is high and the pipe advances, and the beat flag toggles. ``pipe.ready`` is the
advance signal in the second beat, and is low in reset.

``perf.mma_busy`` is asserted in the cycle in which an instruction is accepted and in the next
cycle. An instruction therefore counts two cycles, and a pipe fed back to back is busy in every
cycle. The first beat enters stage 1 before the instruction is accepted, so it is counted one
cycle late.

Warp-wide rule and trap
~~~~~~~~~~~~~~~~~~~~~~~

Only an instruction whose mask is all ones executes. Any other one passes through the stages
in its order and gives a final writeback with ``rd_we`` and the mask clear and no flags. Its trap
report (cause 1, the core-wide warp from ``PARTITION``, the instruction's mask and PC) is
asserted for one cycle, in the cycle in which the collector takes that writeback, which is the
instruction's retirement. The datapath runs
on its sources regardless and its results are dropped.

.. list-table:: Writeback of a matrix instruction
   :header-rows: 1

   * - Field
     - Mask all ones
     - Any other mask
   * - ``data[t]``
     - D for thread t
     - don't care
   * - ``mask``
     - all ones
     - zero
   * - ``rd_we``
     - 1
     - 0
   * - ``fflags``
     - OR of the flags of all 32 outputs
     - zero
   * - ``whole``, ``last``
     - 1
     - 1
   * - ``rclass``
     - other
     - other
   * - ``fcsr_we``
     - 0
     - 0

LSU input (``sct_lsu_in_if``)
-----------------------------

A coalesced copy moves one load and one store per 128-byte line, and the AXI read channel takes
four cycles for that line. With two beats per instruction the LSU input alone would be busy for
all four, so the LSU takes a whole warp register per transfer instead:

- The collector's LSU staging register holds rs1 and rs2 of all 32 lanes and presents them in one
  valid-ready transfer with the head (warp, micro-op, PC, group mask, replay, sequence number
  ``seq``). It can be loaded
  again in the cycle of the transfer, so a partition can send one memory instruction a cycle.
  rs3 and fcsr are not sent.
- The LSU has one input register per partition. ``ready`` is the inverse of that register's full
  bit, a registered signal, so no path runs from the L1D decision back into the collector.
- The address stage loads at most one instruction a cycle, when it is empty or its instruction
  moves on to the check stage. A full input register goes first. Otherwise a transfer on the
  input goes straight into the address stage, and a transfer that does not is written into its
  partition's input register. In the Large build the two partitions alternate when both have a
  candidate of the same kind.
- Within one partition, instructions reach the address stage in transfer order, because the
  input is not ready while its register is full.
- Past the address stage come the check stage, which splits an instruction into line requests,
  and the request stage, which presents one request a cycle to the L1D. A refused request
  hands back every lane of its instruction not yet accepted, and a replay arrives as a new
  transfer with ``replay`` set and its own sequence number.
- The request stage keeps store line images in two buffers. The check stage writes its image
  into the buffer that the staged request does not use, and the request stage takes that
  buffer when it loads the line. The wide image is therefore loaded without waiting for the
  L1D's decision on the staged request.
- Reset empties both the staging register and the input registers. An abort does not touch
  them: an instruction already collected goes through the LSU and retires as any other.

The input registers, address generation and the per-lane checks (misalignment and the shared
range) are a module of their own (``sct_lsu_addr``). So are the request stage with its store
line image and the writeback of a local retirement (``sct_lsu_line``), and the order checks with
the wake-ups and held units of the LSU's waiters (``sct_lsu_order``), which keeps the holds of
each resource in one instance of ``sct_lsu_hold``.

Memory instructions (``sct_lsu_evt_if``)
----------------------------------------

A warp may have up to four memory instructions between issue and acceptance. Their
acceptance stays in issue order within the warp, which is what keeps each thread's accesses
to one address in program order. We number the instructions and check the number where
acceptance is decided.

- Every memory instruction (global or shared load, store, atomic, LR, SC and FENCE) takes the
  warp's next sequence number at issue. The number has 3 bits (``MEM_SEQ_W``) and wraps. At
  most four of a warp's instructions are unaccepted, so their numbers differ by at most three,
  and of two numbers the older is the one the other exceeds by 1 to 3 modulo 8. A replay keeps
  its number. The number goes with the instruction through the issue register, the collector
  unit, the staging register and the LSU input (``seq``).
- A memory instruction issues only while its warp has fewer than four memory instructions
  between issue and acceptance, no replay entry and no refusal arriving in the decision cycle.
  Refused instructions count among the four until they are accepted or dropped. An atomic also
  waits until the warp has no other memory instruction before acceptance, as well as for its
  stores and load misses. FENCE, CSR and ``bar.sync`` still wait for an empty warp.
- An instruction is accepted when the L1D accepts its last line request (a load or store line,
  or an atomic lane), when it is handed to shared memory or to the fence queue, or when the
  check stage retires it because no lane is left to access. The LSU strobes ``accept_valid``
  from its request stage, at most once a cycle for the whole LSU: in the cycle the L1D takes
  the last request, and for a hand-over at the check stage in the next cycle, when the
  instruction passes the request stage. A retirement at the check stage waits in the request
  stage until the writeback port grants its final writeback, and stays there one more cycle,
  the one in which that writeback is offered to the collector. It is accepted in that cycle,
  and no request goes to the L1D in it. The acceptance therefore never depends on the
  writeback arbitration of its own cycle, and the next instruction, loaded behind it, counts
  it already when its order is checked. A
  warp's acceptances come in sequence order, so ``accept_valid`` carries no number.
- The LSU keeps per warp the number of the oldest unaccepted instruction. It rises by one at
  every acceptance of the warp and nothing else moves it. The scheduler keeps the same count,
  and the number of the next issue.

Order check
~~~~~~~~~~~

- A line request goes to the L1D only if its instruction's number is the warp's oldest
  unaccepted number. Otherwise the request stage refuses it itself, with the reason
  ``WAIT_BEHIND`` ("behind an older refusal"), and the L1D never sees it. A hand-over to shared
  memory, a push into the fence queue and a retirement of an instruction without lanes are made
  at the check stage only if the number is the oldest unaccepted one after the acceptances of
  that cycle. Otherwise the instruction moves to the request stage and is refused there with
  ``WAIT_BEHIND``. Shared memory and the fence queue take their instructions as before.
- A shared instruction that is its warp's oldest but finds shared memory unable to take it
  (see LSU resources) moves to the request stage in the same way and is refused there with
  ``WAIT_BANK``. A global atomic, LR or SC that gets no atomic slot at the address stage
  goes on without one and is refused at the request stage with ``WAIT_SLOT``. Neither waits in
  the address or check stage.
- The check stage and the stages before it do not look at the order, because a refusal of an
  older instruction is known only in the request stage.
- A refusal ends the instruction in the LSU: the check stage drops its remaining lines, so every
  later request of the instruction is refused with it, and the refusal carries every lane not
  yet accepted.
- In normal operation nothing is refused and the check costs no cycle: an instruction's first
  request follows the previous instruction's last one by at least a cycle, and the count has
  risen by then. The hand-over check at the check stage takes the acceptance of the same cycle
  into account for the same reason.
- A global load or atomic is refused behind only after its first move, which has recorded its
  failed lanes, so its replay carries lanes that passed the checks. A shared, fence or
  lane-less instruction, and a store with misaligned lanes, is refused behind before anything
  of it is recorded, so its refusal carries every lane of its mask and the replay goes through
  the checks again. A refusal for ``WAIT_BANK`` or ``WAIT_SLOT`` is made the same way, and the
  replay of an atomic refused for ``WAIT_SLOT`` asks for a slot again. The addresses are the
  same, because the write-after-read check keeps rs1.

Refusal, replay and wake-up
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``refuse_valid`` carries the warp, the lanes still to do, the reason and ``refuse_seq``, the
  instruction's number. Only the oldest unaccepted instruction of a warp can be refused for a
  resource: of the L1D (``WAIT_MSHR``, ``WAIT_WTRACK``, ``WAIT_ORDER``, ``WAIT_PORT``) or of the
  LSU (``WAIT_BANK``, ``WAIT_SLOT``). Every other refusal is ``WAIT_BEHIND``. ``REPLAY_PORT``
  counts the refusals for ``WAIT_PORT`` and ``WAIT_SLOT`` together.
- The replay queue has four entries per warp, one for each number modulo 4, so a warp's entries
  are held in sequence order. An entry keeps the lanes still to do and the reason, and replays
  with the micro-op and PC recorded at issue. It never overflows, because only the four
  unaccepted instructions can be refused.
- A ``WAIT_BEHIND`` entry is woken when its number becomes the warp's oldest unaccepted number
  in the scheduler, that is in the cycle after the acceptance of the instruction before it, or
  at its arrival if that acceptance came first.
- An entry that waits on an L1D resource is the oldest of its warp, so a warp has at most one.
  Its wake-up is decided by the LSU for the whole core and sent as ``wake[l]``. A woken entry
  replays with priority over new issue. A warp has at most one woken entry, because the entries
  behind it wait for its acceptance, so its entries leave in sequence order.
- The LSU keeps, per warp, the resource its refused oldest instruction waits on and the age of
  that refusal. ``wake_count[r]`` from the L1D is the number of entries of resource r freed in
  the previous cycle. Each cycle the oldest waiters on r, up to ``wake_count[r]``, are woken. A
  refusal decided in that cycle takes part as the youngest waiter, so a free that its decision
  did not see is never lost. ``wake[l]`` is registered and reaches the scheduler one cycle after
  the decision, at the latest together with the refusal.
- The write-after-read check compares the destination of an issuing instruction with the
  sources of every memory instruction of its warp between issue and acceptance, up to four and
  refused ones included. Each of them counts as not collected until its acceptance, so a replay
  re-reads the operands of its first issue. Retirement comes later as its final writeback.

Held resources
~~~~~~~~~~~~~~

A miss-queue slot, allocation or write tracker entry that wakes a waiter is held for that
waiter's replay, so a fresh request that arrives in between cannot take it and the replay is not
refused again for it. An allocation is a free MSHR together with a free fill slot.

- The allocation units of ``WAIT_MSHR`` are the free miss-queue slots, plus, while the miss
  queue is empty, the lesser of the free MSHRs and the free fill slots. A free that raises that
  lesser number gives one unit back, either the allocation itself or the queue slot of the head
  that takes it, and ``wake_count[WAIT_MSHR]`` counts these units. An MSHR that frees while
  slots are short gives nothing back, and neither does a slot that frees while MSHRs are short.
  A unit given back in a cycle can be allocated from the next cycle, the one in which it is
  counted.
- In the cycle the L1D reports a count, those units are reserved as a whole. From the next
  cycle every waiter woken by them holds one unit, and the units that woke no one are free. The
  LSU sends the number of held units on ``held_count``, and the L1D counts them and the units
  reported in the cycle as reserved.
- A hold belongs to the woken warp and records the number of its oldest instruction. A request
  matches the hold when its warp and number are the hold's. A load miss that needs a new MSHR or
  a queue slot is taken only if the units exceed the reserved count, or if it matches a hold
  and a unit is left. A hit or a merge takes no unit.
- The hold ends when the matching request is decided, whatever the outcome, or when the entry
  is dropped, or at launch. It covers one allocation, which is all a one-line instruction
  needs. A later line of the same replay can be refused for ``WAIT_MSHR`` again. So can the
  held request itself when its line waits in the miss queue.
- A waiter refused for a queued line is woken by the units given back like the others. If its
  replay is refused again, it gives the wake back (see below) and waits again, until the line
  has its MSHR.
- A load is never refused for a full pending-request table. The table has 64 entries, one per
  line tag of the LSU, and an entry keeps its request's tag in use until the answer, so while
  the table is full the LSU has no tag left and holds its next load. The L1D still refuses a
  load miss for a full table, but the checker asserts that no load meets one
  (``a_prt_room_for_load``). A waiter on the table would need a wake from written-back
  requests, because the table can stay full of filled requests after their MSHRs and
  slots have freed.
- The write tracker entries are held in the same way. ``wake_count[WAIT_WTRACK]`` counts the
  entries freed, every warp woken by them holds one entry, and the LSU sends the number of these
  holds on ``wt_held_count``. A store line that matches a tracker hold carries ``req_wt_held``
  and takes an entry if one is free. Any other store line takes one only if the free entries
  exceed ``wt_held_count`` and ``wake_count[WAIT_WTRACK]`` together, and is refused with
  ``WAIT_WTRACK`` otherwise. Fresh stores therefore keep every free entry beyond the held ones,
  and the tracker is not left idle behind a single waiter.
- A tracker hold, like an MSHR hold, ends with the decision on the first request of the replay.
  A store of two lines holds an entry for its first line only, and its second line is treated
  as a fresh one.
- The atomic queue entries of ``WAIT_PORT`` are held in the same way, one per woken warp, with
  ``req_port_held`` and ``port_held_count``. ``wake_count[WAIT_PORT]`` counts the queue entries
  freed. An atomic lane that matches a port hold takes an entry if one is free. Any other takes
  one only if the free entries exceed ``port_held_count`` and ``wake_count[WAIT_PORT]``
  together, and is refused with ``WAIT_PORT`` otherwise. The hold ends with the decision on
  the first lane of the replay, so it covers one lane, and a later lane of the same replay can
  be refused again.
- ``WAIT_ORDER`` holds no entry. Its waiters are woken by count as above. A store or atomic
  refused for order holds its line instead (see LSU and L1D).
- A woken replay gives its wake back when its entry is dropped, or when its request is decided
  without taking an entry of the resource it was woken for (refused for another reason, or for
  ``WAIT_MSHR`` a hit or a merge). The LSU adds such wakes to the next cycle's count of that
  resource, and a unit of ``WAIT_MSHR`` or a tracker entry given back stays reserved until
  then. Without this an abort, or a refusal of the replay for another resource, could leave the
  remaining waiters with nothing to wake them.
- A waiter dropped in a cycle takes no wake in that cycle, so the wake goes to the next one.
- The counts on both sides are registers, so the decision compares registered values. The
  L1D works out its free MSHRs, free fill slots and units for the next cycle both with and
  without a load miss in the current one, and the miss selects one. A miss that takes a new
  MSHR lowers the free MSHRs and fill slots, one that takes a queue slot lowers the free queue
  slots, and a merge moves none of them. A merge into a slot whose last answer leaves in the
  same cycle keeps that slot busy, so the with-miss count leaves out the slot's free and no unit
  is given back for it. The checker asserts that the held units and the units reported in the
  previous cycle never exceed the units (``a_reserved_within_units``), allowing one for a queue
  head that takes a freed MSHR in the current cycle.
- The LSU's ``held_count`` equals the number of holds in every cycle. The LSU counts the holds
  that start or end apart from the staged request, and the decision on that request moves the
  sum by one. A hold that ends by a drop or a launch in the cycle its request is decided is
  counted once, as a drop. The checkers assert in every cycle that each of these registered
  counts equals the count taken from the holds, the MSHR and fill slot states and the queue.

LSU resources
~~~~~~~~~~~~~

Two resources of the LSU refuse like those of the L1D, so that no instruction waits in the
address or check stage for something that the instructions behind it would have to free:

- ``WAIT_BANK``: a shared instruction is handed over into the waiting register of shared memory
  while it is empty (``free_o``), or into the spare register behind it (``spare_o``). The spare
  register is the unit. A shared instruction that finds no room is refused.
- ``WAIT_SLOT``: the four atomic slots. A global atomic, LR or SC takes a slot at the address
  stage for its first pass and keeps it through every refusal until every accepted lane is
  answered and the atomic retires, also when it is dropped, because the slot gathers the old
  values of its accepted lanes. An atomic with no lane left to access takes no slot. A warp
  has at most one such instruction unaccepted, because an atomic issues only while its warp has
  no other memory instruction before acceptance.

Without the refusal, four atomics refused for ``WAIT_ORDER`` hold the four slots, a fifth one
waits in the address stage for a slot, and their replays wait behind it. The slots are not
sized to the warps instead, because each is a 32-lane result register.

The LSU hands out these units itself, without the L1D's counts:

- Each cycle the oldest waiters on a resource are woken, as many as its free units beyond
  those held. A refusal decided in the cycle takes part as the youngest waiter.
- A woken waiter holds one unit from the cycle after its wake until its replay takes the local
  step (the hand-over, or the slot at the address stage) or is refused again, or until its
  entry is dropped or its warp launched. Because the count is taken from the free units in
  every cycle, a hold that ends without taking its unit needs no wake given back.
- Any other atomic takes a slot, and any other shared instruction the spare register, only if
  the free units exceed the held ones and the refusal of the cycle, and no waiter on the
  resource was left unwoken in the previous cycle. This holds for a first pass and for a replay
  refused behind alike. Both are taken from registers, so no count of waiters
  reaches the stage that takes the unit. In a cycle that wakes older waiters with units to
  spare the instruction is refused although one would be left, which costs it a replay. The
  held instruction itself takes its unit.
- The waiting register is never held. A hold lasts for the replay's trip through the scheduler
  and the collector, and if fresh shared instructions had to leave the whole of shared memory
  to it, every shared instruction of that time would be refused as well and the refusals would
  feed each other. A woken replay that finds the waiting register empty goes there and leaves
  the spare register unused.
- A woken replay is therefore never refused again for its own resource.

Bound on the wait
~~~~~~~~~~~~~~~~~

The wait of a refused instruction grows with the L2's latencies, which the core does not bound,
so we bound it in events of the core: units freed, acceptances and replays. The replay queue and
its wake-up are not seen at the core's ports, so the bound is given here and not in the interface
specification. N is the number of warps of the core (8 in the Small build, 32 in the Large
build), W the number of warps of a partition (8 and 16), and a unit is an allocation unit of
``WAIT_MSHR`` or an entry of the write tracker.

- Waiters on one resource are woken in the order of their refusals, and a replay refused again
  joins as the youngest. A waiter is woken at the latest in the cycle in which the units of its
  resource freed or given back since its refusal, that cycle included, outnumber the waiters
  older than it. A warp has one waiter, so this is after at most N units.
- A woken entry is passed by at most 4 x (W - 1) replays of other warps of its partition (28 in
  the Small build, 60 in the Large build), counted from the later of its wake and the latest
  refusal of its own warp. The replay pick goes to the warp whose latest refusal is oldest, and
  a warp refused before that point has at most four entries, each of which replays once before
  the warp is refused again and becomes younger. The entry's own warp can be refused at most
  three more times while the entry waits (its younger instructions, refused behind it), so at
  most 16 x (W - 1) replays pass it in all.
- An entry refused behind is woken in the cycle after the acceptance of the instruction before
  it.
- The first request of a woken replay is not refused for the resource it was woken for, because
  no fresh request can take its unit. The exception is a load whose line waits in the miss
  queue, which is refused again until the line has its MSHR, at most 16 allocations later. Every
  other wake moves its instruction on by at least one line, or ends in a refusal for another
  resource.

An instruction with n lines left is therefore accepted after at most n x N units of its
resource, with the miss-queue waits of its loads on top. A warp's replay entries are all gone
after at most L x N units, where L is the number of lines of its unaccepted instructions (up to
4 x 32 = 128).

While a waiter exists, every entry of its resource is busy or held. The 32 MSHRs therefore free
at least 32 units in every T_R cycles, and the write tracker at least 48 in every T_W cycles.
T_R is the longest hold of an MSHR (its AR wait, the read latency and four beats), and T_W that
of a tracker entry (the AW and W transfers and the write latency). A warp can therefore keep
replay entries for about L x N x T_R / 32 cycles on loads, or L x N x T_W / 48 on stores, plus a
few cycles of replay path per line. With L = 128 and T_R = 310 cycles this is about 9,900 cycles in
the Small build and 39,700 in the Large build, which is why the checkers count events and not
cycles.

The L1D frees an MSHR at its last data beat and keeps the line in a fill slot until it is
answered and installed, with 40 fill slots for 32 MSHRs. The bound holds because of two more
rules of the L1D:

- An MSHR that frees counts as a unit of ``WAIT_MSHR`` only when a fill slot is free for the
  allocation. One that frees while every fill slot is busy counts when a slot frees. Otherwise a
  woken load could be refused again for the unit that woke it.
- Ordering waiters are woken when a fill slot frees. An MSHR free wakes none of them, because a
  store to a line is refused until the line's fill slot frees, which comes after its MSHR has
  freed.

T_R then gains the wait for a fill slot only while all 40 are busy, which does not happen while
the answers keep pace with the R channel.

A store or atomic refused for ``WAIT_ORDER`` is woken at every fill slot free and is refused
again while its line still has a fill slot or a queued miss. Without the line hold, a load that
misses the line between that free and the replay would allocate it anew, and two warps that
spin on a lock line with a load and a FENCE on every pass could refuse the releasing store on
every pass. With the hold, no miss to the line takes a new MSHR or queue slot from the first
refusal on, so the request waits only for the units of its line present at that refusal: its
busy fill slots (one for each open MSHR of the line) and at most one queued miss, which takes a
slot when it reaches an MSHR. The wait is then bounded as follows:

- The request is refused for ``WAIT_ORDER`` only while one of those slots, or that queued miss
  or the slot it takes, is busy. The queued miss takes its MSHR within 16 allocations, and every
  slot frees within T_R of its MSHR's allocation plus its answers.
- The free of the last of them wakes the request, and its replay, passed by at most 16 x (W - 1)
  replays of other warps (younger instructions of its own warp can be refused behind it after
  the wake), is accepted, or is refused for the write tracker or the atomic queue (both bounded
  as above). A line request of a store or atomic therefore waits for at most 41 fill slot frees
  of its line, the 40 slots and the one its queued miss takes. The hold is per line request: a
  store over two lines holds the first only until that request is accepted, and its second line
  may then be refused afresh, so the store waits for at most 41 frees of each of its lines. An
  atomic's line request is one lane. An atomic lane refused for the atomic queue leaves a gap
  after the lanes accepted before it, in which a load miss of another warp can open a refill of
  the line, so an atomic waits for at most 41 frees for each of its lanes.
- A load refused behind a held line is woken by every slot free and by the end of the hold, and
  then waits like any other miss.

The scheduler checker asserts the order of the wakes within its partition
(``a_replay_wake_order``) and the count of replays that pass a woken entry
(``a_replay_passed``). The LSU checker asserts that every waiter is woken within N units of its
resource (``a_wake_within_units``), and that the first request of a woken store is not refused
for the write tracker (``a_wt_wake_kept``) and that a tracker hold covers no second line of its
replay (``a_wt_hold_first_line``), and the same for the atomic queue (``a_port_wake_kept``,
``a_port_hold_first_lane``). For the units of the LSU it asserts that the held count equals the
holds and never exceeds the free units, and that a woken replay is not refused again for its
unit (``g_unit[*].a_wake_kept``). It also asserts that no atomic waits in the address stage and
no shared instruction waits in the check stage (``a_atomic_no_wait``, ``a_shared_no_wait``). The
L1D checker keeps its own count of busy tracker entries and asserts that no store is refused for
the tracker while the free entries exceed the held and reported ones (``a_wt_fresh_room``). It
also keeps its own copy of the line holds, with the fill slots and queued miss of each held line
at its first refusal, and asserts that no miss to a held line takes a new MSHR or queue slot
(``a_order_hold_no_miss``) and that a held request is refused for ``WAIT_ORDER`` only while one
of those recorded units is busy (``a_order_hold_bound``). The LSU checker asserts that the
acceptance that ends a hold is of the held line (``a_order_hold_line``), because a replay starts
at its lowest lane left, which is the lead lane of the refused request.

Abort and launch
~~~~~~~~~~~~~~~~

- An abort drops every entry of the warp. A refusal that arrives while its warp's abort is high
  is dropped at once. Both are announced on ``drop[l][m]``.
- A dropped instruction is not accepted, so the LSU's oldest-unaccepted count stays at it and
  every younger instruction of the warp that reaches the LSU is refused behind it and dropped
  in turn. Every instruction of an aborting warp is therefore accepted or dropped, each retires
  once, and the drain ends.
- The LSU keeps, per warp and number modulo 4, the load table entry or atomic slot of an
  instruction, so that a drop finds the instruction it names. A refused load keeps its load
  table entry, and the table has an entry for every memory instruction that can be unaccepted
  (four per warp, at least 64), so a full table always holds an accepted load, which drains.
  A smaller table could fill with refused loads while a fresh load waits for an entry ahead of
  the replays that would free them. A dropped store is retired once the warp has no write burst
  outstanding. A dropped shared, fence or lane-less instruction has no table entry, and the LSU
  sends its final writeback itself.
- Warp launch resets the warp's issue number, oldest-unaccepted count and replay entries in the
  scheduler, and its oldest-unaccepted count, waiter record, woken record and hold in the LSU. A slot is
  launched only when its warp is idle, so nothing of the previous CTA is still numbered.

Trap reports
~~~~~~~~~~~~

- Trapping lanes are reported by the LSU on its trap port in the cycle in which the collector
  takes the instruction's last writeback. That is the cycle of its bank write and of its
  retirement on ``sct_retire_if``, because the collector takes a writeback that merges into a
  partly written row (a load with misaligned lanes is one) only in its write cycle, a cycle
  after it reads the row. The report is therefore not registered in the LSU: it is the writeback
  register's trap bit and the collector's ``ready``.
- The ALU follows the same rule for a misaligned jump. Its report is the output register's trap
  bit and the collector's ``ready``, so a writeback that the collector holds off delays the
  report with it. The jump writes no register, so the collector takes it without a bank write.
  Any later pipe with a trap port reports the same way.
- Dispatch registers every trap source, so reports that retire in one cycle are compared in one
  cycle. Within one CTA the warp with the lower index in the CTA (``ctx_order``, the warp field
  of the report) wins. The slot number is never compared, because a CTA's warps can sit in
  slots of either order on the Large build.
- At most one writeback with trapping lanes is in the LSU's writeback registers, over both
  partitions, so the LSU never has two reports in one cycle. At most one source with trapping
  lanes is granted in a cycle over both partitions, and none while another one waits for the
  collector. A trapping source that loses is not granted, and its partition's writeback
  register loads nothing in that cycle.
- The instruction retires once, with the lanes that did not trap written back, and gives one
  report: the lanes of its first cause in the order uncorrectable source, misaligned, shared
  range, and access fault or uncorrectable shared word. Lanes with a later cause are neither
  written back nor reported.
- A lane of a global instruction that fails the misalignment or shared range check is done at
  its first pass through the address stage. It never reaches memory, is never among a
  refusal's lanes, and counts as accepted for ``accept_valid``. The other lanes of the
  instruction go on to memory as usual. A replay of a global instruction carries only lanes
  that passed both checks, and its addresses are unchanged because the write-after-read hold
  keeps rs1, so it never fails a check. The instructions refused behind an older one before
  anything of them is recorded are the exception, as given under Order check.
- The failed lanes of the first pass wait for the retirement in the table that retires the
  instruction:

  .. list-table::
     :header-rows: 1

     * - Instruction
       - Where the failed lanes wait
     * - Global load
       - its load table entry, in the error mask, with a flag that marks them as misaligned so
         that the mask takes no access fault
     * - Global atomic
       - its atomic slot
     * - Global store
       - the warp's store error mask, with the same flag
     * - Shared load, store or atomic
       - the instruction's own registers in shared memory, from the hand-over to the
         writeback (see Shared memory)
     * - No lane left to access
       - the retirement that the check stage sends itself

- The store error mask is kept per warp and follows the warp's write responses in order. A store
  with misaligned lanes therefore waits in the check stage, before its first line, until its warp
  has no write burst outstanding. This holds the LSU only for an instruction that traps.

LSU and L1D (``sct_dmem_if``)
-----------------------------

- The LSU sends at most one line request a cycle: a load line, a store line or one atomic lane.
  The L1D decides in the cycle it raises ``req_ready``: accepted, or refused with
  ``req_refuse`` and the resource. The acceptance reaches the scheduler in the same cycle. A
  refusal, by the L1D or by the LSU's order check, is registered and reaches it one cycle later.
- Each request carries ``req_held`` when it matches an MSHR hold and ``req_wt_held`` when it
  matches a tracker hold (see Held resources).
- Load responses carry the whole line with the LSU's tag (64 tags) and a per-beat error mask.
  The LSU keeps each lane's offset in a 64 x 256 RAM and extracts and extends the data.
- The LSU builds a store's line image and strobes, the highest lane winning a shared byte. The
  L1D sends one INCR burst from the first to the last written beat and returns one completion per
  burst, in order, with the warp, lanes, PC, error, launch generation and a final-burst flag.
- Atomics complete one lane at a time in request order. Fences go one at a time through
  ``fence_valid`` and ``fence_ready`` and end with ``fence_done``.
- A FENCE, or the fence of an acquire atomic, waits for every write and atomic accepted before
  it, from any warp, and for the fill slots and queued misses present when it arrived. Every
  MSHR has a fill slot, so this covers the open MSHRs. Slots still busy when it invalidates are
  marked stale (see below).
- A store or atomic to a line with a queued miss or a busy fill slot, installed or not, is
  refused with ``WAIT_ORDER``. Ordering refusals are woken with a count equal to the number of
  warps whenever a fill slot frees. MSHR refusals are woken per allocation that becomes
  possible, and port refusals per atomic queue entry freed (see Held resources). An atomic lane
  that finds the atomic queue full is refused with ``WAIT_PORT``.
- The L1D holds ``req_ready`` low only for a load hit that meets an install or a load output
  queue without room, for a store line whose write buffer is full, and in the first cycle after
  reset. The LSU's address stage waits only for a load table entry of a first pass of a load,
  which a full table frees by an accepted load (see Abort and launch), and its check stage only
  for a line tag of a load, for room in the fence queue and, for a store with misaligned lanes,
  for its warp's write responses. Each of these is freed by requests already accepted, never
  by an instruction behind the one that waits.
- A store or atomic request refused with ``WAIT_ORDER`` holds its line from that refusal until a
  store or atomic request of its warp is accepted, or until its instruction is dropped. While a
  line is held, a load miss to it that does not merge into the line's MSHR or fill slot is
  refused with ``WAIT_ORDER`` and waits behind the held request. Hits and merges are taken as
  usual. The hold starts at the refusal and not at the wake, because the L1D sees only the
  refusal, and a miss taken in between would add a refill to the wait.
- The L1D keeps one held line per warp (``order_hold_q``), because only a warp's oldest
  instruction reaches it. A drop or a launch of the warp reaches it on ``order_drop``. Every
  end of a hold wakes the ordering waiters as a slot free does, so the loads refused behind it
  are woken even when no slot frees afterwards.
- A load miss to a line that is already in the miss queue is refused rather than merged.
- A 2-bit launch generation per warp slot drops completions that arrive after the slot was
  launched again.
- Misalignment wins over the shared range check, and a lane has one cause. Load, store and
  atomic faults are reported once per instruction with every faulting lane, unless the
  instruction has misaligned lanes, which then make up its report.

Fill slots
~~~~~~~~~~

An MSHR only tracks a read on the AXI channel. The line itself belongs to a fill slot
(``sct_l1d_fill``), taken together with the MSHR at allocation, which holds the beats, the
answers still owed and the install. The MSHR frees in the cycle its last beat is accepted on R,
so it can be allocated again in the next cycle and send its next AR in the cycle after, while
its previous line is still being answered from the slot.

- There are 40 fill slots against 32 MSHRs in both builds. An allocation needs a free MSHR and
  a free slot, so the eight spare slots let the MSHRs run at the R rate while a few lines wait
  for their answers.
- Each pending request names its slot, not its MSHR. A queued miss is given the slot when the
  queue head is allocated.
- The beats are written into four beat banks, one per beat, each with a row per slot. Each bank
  is a 64 x 256 macro with 40 rows used. R beats are registered once before they are written.
- The fill engine takes one complete slot at a time. It reads the row once into a line
  register, which serves the install and every answer of the slot, so a bank takes one beat
  write and one row read per line.
- A slot that completes while the engine is busy waits. The engine takes waiting slots in the
  order in which their last beats arrived, from a 40-entry queue of slot numbers, and reads
  each bank in a cycle in which the bank takes no beat.
- When no slot waits and the engine is free as a last beat leaves the R register, it takes that
  slot in that cycle. The last beat is forwarded from the R register and the other three banks
  are read at once, so the line is in the line register two cycles after the last beat was
  accepted. While any slot waits, the new slot joins the queue instead. Taking it directly would
  let a stream of lines with several answers each, arriving every four cycles, keep a waiting
  slot out of the engine for as long as the stream lasts.
- A waiting slot is therefore taken within 40 takes of the engine, its own included. The
  checker asserts this bound (``a_waiting_slot_bound``). While beats arrive, a slot taken from
  the queue spends two cycles on bank reads before its first answer, so under a steady R stream
  a backlog shrinks only while lines carry one answer each.
- The line installs in the first cycle the engine holds it, unless a beat was errored or the
  slot is stale. Answers leave one per cycle from that cycle on. A held answer (the load
  output full) waits in its slot with the rest of the slot's answers and holds no MSHR.
- A load miss to a line with a busy slot merges into the slot up to its install cycle, even
  when the line is not installed. From the next cycle a miss to the line hits, or takes a new
  MSHR and slot if the line was not installed. A line is therefore in at most one MSHR or open
  slot that is not stale.
- The slot frees once its answers are out, unless a miss merges into it in that cycle.
- An abort needs nothing of its own. Every accepted load of an aborting warp is answered and
  retired as usual, so the slots drain like the MSHRs before the CTA's resources are freed.
- ``MSHR_FULL`` counts only the cycles in which every MSHR is busy. Allocation also stops with
  MSHRs free when every fill slot is busy, which needs answers held at the load output. No
  counter separates that limit. ``MISS_QUEUED`` still counts the cycles in which a miss waits
  for it, and in simulation the checker's cover point ``c_slots_all_busy`` records it.

.. list-table::
   :header-rows: 1

   * - Slot state
     - Entered when
     - Left when
   * - ``SLOT_FILL``
     - allocation with an MSHR
     - the last beat leaves the R register
   * - ``SLOT_FULL``
     - the last beat, with the engine busy or another slot waiting
     - the engine takes the slot
   * - ``SLOT_TAKEN``
     - the engine takes the slot
     - every answer is out
   * - ``SLOT_FREE``
     - reset, or every answer is out
     - allocation

Stale MSHRs
~~~~~~~~~~~

The L1D has 32 MSHRs and 40 fill slots in both builds, a miss queue of 16 entries and 64
pending requests. It takes a fence only while no fence is running, so the next fence starts in
the cycle after the previous one's invalidation at the earliest.

The invalidation that ends a fence marks stale every MSHR and fill slot that is busy at the
start of its cycle. An MSHR and slot allocated in that cycle, by a new miss or by the
miss-queue head, stay fresh, because their AR leaves in a later cycle and reads the L2 after
the fence. A request decided in that cycle sees the stale bits as the previous cycle left them,
so a load miss may still merge into a slot that is being marked, and is answered by it. The
fencing warp has no request in flight, so none of its loads is merged there. A stale MSHR still
sends its AR, behind the same write and atomic holds as before, and frees at its last beat like
any other. A stale slot:

- answers the requests that merged into it before the invalidation, and frees and wakes
  waiters as any other slot;
- installs nothing and takes no further merges;
- keeps its line busy, so a store or atomic to the line is refused with ``WAIT_ORDER`` until it
  frees;
- counts among the slots that a later fence waits for.

The install of a slot is decided in the cycle before it, from the slot's stale bit and the
invalidation strobe of that cycle, so a slot busy at any invalidation before its install cycle
installs nothing. An install that falls in the invalidation cycle itself is written into the
data and tags, and the invalidation then clears its valid bit with all the others, because the
invalidation is applied after the install. The line is read again by the next miss. The
checker asserts that no valid bit survives an invalidation (``a_inval_clears_lines``) and
that no slot busy at an invalidation installs after it (``a_no_install_from_before_inval``).

A load miss to a line that has only a stale slot takes a new MSHR and slot, or joins the miss
queue when no allocation is free or the queue is not empty. A line has at most one fresh open
slot or queued miss, and at most one stale MSHR besides it, because the fence that could mark
the fresh MSHR stale starts after the stale one was marked and waits for its slot to free.
Slots that have read their line may stay busy beside these while they answer.

The two MSHRs of such a line have different ARIDs, and the AXI slave may serve reads of
different IDs in any order. A fresh MSHR therefore holds its AR while a stale MSHR of its line
lacks data. An MSHR lacks data from its allocation until its last R beat is accepted, whatever
the response of that beat, so an errored read ends the hold as a good one does. The MSHR frees
in that cycle, so a busy stale MSHR is one that lacks data. Without this hold, a thread whose
first load of a word waits on the stale MSHR's line and whose second load hits the fresh
MSHR's line could receive another core's newer value first and the older value second.

The hold is taken from the MSHR line compare that the allocation already makes, so the lookup
gains no search:

- A miss that takes an MSHR at once records the index of the stale MSHR of its line that lacks
  data. A miss that joins the queue records it in its queue entry.
- In every cycle, each MSHR and each queue entry that holds a record checks whether the
  recorded MSHR is still busy and stale, and drops the record if not. The queue head passes its
  record to its MSHR only if it passes the same check in that cycle.
- The recorded MSHR is seen free in the cycle after its last beat, so every record of it is
  dropped in that cycle, and none is written in it because the lookup no longer finds the
  MSHR. If the index is allocated again in that cycle, the new MSHR is fresh and cannot be
  marked stale before the cycle after, so no record ever points to the new line.
- The fresh MSHR may present its AR two cycles after the stale MSHR's last beat on the R
  channel at the earliest.
- A stale MSHR never carries the hold, because the fence that marked it waited for every older
  stale slot to free. A held AR therefore waits only for ARs that are held for writes and
  atomics. An accepted write or atomic waits for no MSHR and no fence, so no cycle of holds can
  form.

Any MSHR whose holds are clear may present its AR, the lowest index first, and data and
instruction refills take turns when both wait. A held MSHR is no candidate, so it delays
neither other MSHRs nor instruction refills. Without a stale MSHR no record is made, so the
hold costs nothing in normal operation.

Every AR hold of a data-cache refill is in this table. An instruction refill has none, and a
presented AR stays on the channel until taken.

.. list-table::
   :header-rows: 1

   * - Hold
     - Set at
     - Released when
   * - Writes (``hold_wr_q``)
     - allocation, if an unanswered write is to the line
     - every write accepted before the allocation is answered
   * - Atomics (``hold_at_q``)
     - allocation, if an unanswered atomic is to the line
     - every atomic accepted before the allocation is answered
   * - Stale MSHR (``hold_stale_q``)
     - allocation, if a stale MSHR of the line lacks data
     - that MSHR is free

Shared memory (``sct_lsu_smem``)
--------------------------------

Shared memory has 32 banks of one 32-bit word. Byte address ``a`` (the CTA's window base
already added) is in bank ``a[6:2]`` at row ``a >> 7``. Each bank is a single-port RAM behind
the RAM wrapper, placed on ``fakeram7_256x32`` macros in both builds:

.. list-table::
   :header-rows: 1

   * - Build
     - Rows per bank
     - Macros per bank
     - Macros
   * - Small (16 KB)
     - 128, in rows 0 to 127 of one macro
     - 1
     - 32
   * - Large (64 KB)
     - 512
     - 2
     - 64

The platform has no shallower 32-bit macro, so half of each Small macro is unused. The macros
have no write mask and a registered read, so a bank does either one read or one whole-word write
in a cycle, and read data appear in the next cycle.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``free_o``
     - out
     - the waiting register is empty, so an instruction can be handed over (registered)
   * - ``spare_o``
     - out
     - the spare register is empty, so an instruction can be handed over while ``free_o`` is
       low (registered)
   * - ``start_i``, ``inst_i``, ``lanes_i``, ``addr_i``, ``data_i``, ``trap_i``
     - in
     - hand-over of one shared instruction: its micro-op, the lanes to access (never empty), the
       byte addresses in shared memory, the store or atomic operands, and its failed lanes
   * - ``wb_valid_o``, ``wb_part_o``, ``wb_o``, ``wb_trap_o``
     - out
     - the writeback of the oldest finished instruction, with its failed lanes
   * - ``wb_gnt_i``
     - in
     - the writeback is taken in this cycle
   * - ``round_o``, ``busy_o``
     - out
     - counter strobes, registered

Pipeline
~~~~~~~~

An instruction passes these registers:

- Waiting register. The check stage hands over one instruction a cycle with ``start_i`` while
  ``free_o`` is high. ``free_o`` is the inverse of the waiting register's valid bit, a registered
  signal. An instruction goes straight into the round register when that register is empty or
  starts the last round of its instruction in the same cycle, and nothing waits. Otherwise it
  waits, and it moves into the round register in the cycle the round register starts its last
  round. The first round of an instruction therefore follows the last round of the previous one
  with no idle cycle. The last round is the one that serves every lane still pending, once the
  lanes that wait on a write in D (see Rounds) are taken out, so the round register is never
  loaded while it holds a pending lane.
- Spare register. A hand-over while the waiting register is full goes into the spare register,
  which moves into the waiting register in the cycle that one moves on. A hand-over in that
  cycle goes into the waiting register if the spare is empty and into the spare otherwise, so
  the spare is full only while the waiting register is, and instructions keep their hand-over
  order. Who may take the spare is given under LSU resources.
- Round register (R). It holds the instruction's bank, row and byte per lane, its store data and
  its pending lanes. Each cycle it selects one round and accesses the banks.
- Data stage (D), one cycle after the round. Read data return, load and atomic values are placed
  into the gather register, and a read-modify-write round writes its modified words.
- Gather and result registers. The writeback of an instruction whose last round is in D is
  presented from D itself, through the gather register's lanes from earlier rounds. The result
  register and the gather register hold a finished instruction whose writeback is not granted.

A conflict-free instruction handed over in cycle t has its round in t+1 and presents its
writeback in t+2. Each of these registers has a valid bit that reset clears, and reset leaves
the banks as they are.

Rounds
~~~~~~

- In each bank the lead is the lowest pending lane. A load or store round serves, in every bank
  at once, the pending lanes that access the lead's word. Loads of one word are served together
  (broadcast), and stores to one word are merged, the highest lane taking a byte written by
  several lanes. An atomic round serves only the lead of each bank, so several lanes on one word
  are performed one per round in increasing lane order.
- Without a pending write (below), an instruction takes as many rounds as the largest number of
  distinct words that its lanes access in one bank, or for an atomic the largest number of
  lanes in one bank. A k-way conflict costs k rounds, a broadcast one, and 32 lanes of one
  atomic on one word 32 rounds.
- Loads read in their round. Word stores write in their round, with no read. Sub-word stores and
  atomics read in their round and write the modified word in D, one cycle later.
- A bank written in D by a read-modify-write round has no port left for the round of that cycle.
  That round may still read the word being written: it takes the written value from a forward
  register instead of the bank, and its lanes are served. Its lanes that use the bank in any
  other way (another word, or a word store) stay pending for a later round, while its lanes in
  other banks are served. A read-modify-write round therefore holds a bank for a second cycle
  only where the next round uses it, and then costs one round more.
- A cycle in which every pending lane waits on such a write serves nothing and is not a round.
- 32 lanes adding to one word take 32 rounds in 32 consecutive cycles: each round reads the word
  through the forward register while the previous round writes it.

The conflict logic is computed from the round register alone (bank and row compares of every
pair of lanes, the lowest pending lane of each bank by a prefix OR, and the lead's row per
bank), and bank addresses and write enables of a round depend on no signal from outside shared
memory.

Result register
~~~~~~~~~~~~~~~

- ``wb_valid_o`` shows, in this order: the result register, the gather register when it holds a
  finished instruction, or D when it holds the last round of an instruction.
- An instruction presented from D and not granted goes to the result register. One that
  finishes in D while the result register is full stays in the gather register, which then holds
  it. Rounds of later instructions go on while only the result register is full.
- The round register starts no round while the gather register holds an instruction, or while
  the result register is full and D holds a last round (the gather register may hold that
  instruction in the next cycle). No lane is lost however long the grant is held off, and the
  waiting register fills and ``free_o`` falls.
- With one-round instructions waiting, a grant held off for a single cycle costs two cycles of
  rounds: the held instruction waits in the result register for one cycle and the next one in
  the gather register for another. A hold of either of the last two writebacks of a stream
  costs one cycle. On the Small build the grant is held this way whenever the collector leaves
  the LSU's single writeback register full for a cycle, or another source of the LSU takes it.
- A shared or atomic instruction writes back once with all its lanes (``whole`` set). A store
  writes back with no lanes and retires when written: its last write is done in its last round
  or, for a sub-word store, in D, which is no later than the cycle its writeback is presented.
- Lanes that failed the misaligned or shared range check travel with their instruction through
  every register above (``trap_i`` at the hand-over) and leave on ``wb_trap_o`` with its
  writeback, so the trap is reported at the instruction's retirement. An instruction that has
  no lane left to access is retired by the check stage and never reaches shared memory.

Order of shared accesses
~~~~~~~~~~~~~~~~~~~~~~~~

- Shared memory performs instructions in the order in which the check stage hands them over,
  which follows issue order within each warp. Every access of an instruction is performed after
  every access of the instructions handed over before it and before every access of the ones
  after it. A read forwarded from a pending write reads the value written.
- Results are granted in the same order, at most one a cycle. A granted result is presented on
  its partition's writeback port (``wb[p].valid``) from the next cycle, so the order in which
  shared instructions are first presented on the LSU writeback ports, over both partitions, is
  the order in which they were performed. Two shared instructions are never first presented in
  the same cycle. Their ``last`` writebacks may complete in another order between the two
  partitions of the Large build, because each partition's port waits for its own ``ready``.
- For stores and atomics of different warps to one word this gives one order: the order of first
  presentation. A shared load returns the value left by every shared store and atomic presented
  before it and by none presented after it.

Counters
~~~~~~~~

Shared memory strobes two counters of the control registers: ``SMEM_ROUNDS`` in each cycle a
round serves at least one lane, and ``SMEM_BUSY`` in each cycle any of its registers holds an
instruction. A stream of n conflict-free loads or word stores, with every writeback granted when
presented, counts n rounds and n + 1 busy cycles. Each gap in the hand-overs of such a stream
therefore adds one busy cycle without a round.

Copy bandwidth
--------------

The copy kernels of ``make test`` hand out the data in chunks. Each warp starts on the chunk of
its own index and takes the next one from a counter of its CTA with a global atomic from lane 0,
one chunk ahead, so the atomic's round trip and the divergence around it are hidden behind the
loads in flight. The warps therefore run until the counter is empty and finish within one chunk
of each other. Inside a chunk the data registers rotate: each is stored and then loaded with the
line one rotation ahead, with immediate offsets from one base, so a store waits only for the
oldest load of its warp.

.. list-table::
   :header-rows: 1

   * - Test
     - Registers
     - Chunk
     - Bytes moved
   * - ``copy`` (Small)
     - 8
     - 32 lines (4 KB)
     - 1,048,576
   * - ``copy_pipelined`` (Small)
     - 6
     - 24 lines (3 KB)
     - 1,050,624
   * - ``copy_large`` (Large, four CTAs)
     - 8
     - 32 lines (4 KB)
     - 4 x 262,144
   * - ``copy_pipelined_large`` (Large, four CTAs)
     - 6
     - 24 lines (3 KB)
     - 4 x 264,192

The figures below were printed by these tests of ``make test``, which run with ``--axi-stats``
at 128-cycle read latency. The window runs from the first to the last R beat, instruction
refills included. A round is the time from an AR to the next AR on the same ARID (0 to 31).

.. list-table::
   :header-rows: 1

   * - Figure
     - ``copy``
     - ``copy_pipelined``
     - ``copy_large``
     - ``copy_pipelined_large``
   * - AXI read data, share of 32 B/cycle
     - 92.8%
     - 92.5%
     - 92.9%
     - 93.5%
   * - Same, middle 80% of the window
     - 95.3%
     - 95.3%
     - 95.5%
     - 95.8%
   * - Window, cycles
     - 35,335
     - 35,528
     - 35,276
     - 35,354
   * - R channel busy, first and last tenth
     - 77.5%, 87.8%
     - 73.7%, 88.1%
     - 84.9%, 80.7%
     - 81.8%, 86.5%
   * - R channel busy, second to ninth tenth
     - 92.9 to 96.3%
     - 92.3 to 96.3%
     - 92.9 to 96.3%
     - 94.3 to 96.3%
   * - Round, mean (minimum, maximum), cycles
     - 135.7 (133, 508)
     - 135.6 (133, 487)
     - 135.2 (133, 565)
     - 134.6 (133, 351)
   * - AR to last beat, mean, cycles
     - 131.4
     - 131.4
     - 131.4
     - 131.5
   * - Last beat to next AR, mean, cycles
     - 4.2
     - 4.2
     - 3.7
     - 3.1
   * - Rounds, all
     - 8,160
     - 8,176
     - 8,160
     - 8,224
   * - Rounds with the next AR 2 cycles after the last beat
     - 7,441
     - 7,493
     - 7,602
     - 7,753
   * - Same, 3 or 4 cycles
     - 175
     - 189
     - 59
     - 76
   * - Same, 5 to 8 cycles
     - 223
     - 127
     - 153
     - 141
   * - Same, 9 to 16 cycles
     - 100
     - 68
     - 161
     - 120
   * - Same, more than 16 cycles
     - 221
     - 299
     - 185
     - 134
   * - REPLAY_MSHR, REPLAY_BEHIND
     - 0, 0
     - 0, 0
     - 1,022, 561
     - 1,064, 560
   * - REPLAY_WTRACK, REPLAY_ORDER, REPLAY_BANK, REPLAY_PORT
     - 0
     - 0
     - 0
     - 0
   * - MSHR_FULL, cycles
     - 23,472
     - 23,942
     - 24,026
     - 24,573
   * - STALL_SB, cycles (partition 0, 1)
     - 2,179
     - 655
     - 754, 623
     - 399, 485

All four meet the 90% target. In the middle of the run the MSHRs are the limit. They are all
busy in 66 to 70% of the window, and the mean round of 135.7 cycles in ``copy`` gives at most
94.3%, against the 142.2 cycles that 90% allows. The rest of the loss is at the two ends of the
window:

- The window opens with the first instruction refill, and the code is fetched line by line as
  the warps first reach it, and each refill stalls the warps that reach its line while their
  loads drain.
- After the counter is empty the warps still owe up to one chunk each, and the last round drains
  with fewer than 32 misses in flight.

Before the counter, each warp moved a fixed share of the lines. Under greedy-then-oldest issue
the warps finished unevenly, and the last ones could not keep 32 misses in flight. ``copy`` then
reached 80.0% on the Small build, with 90.1 to 93.1% from the second to the eighth tenth and
52.1% and 20.0% in the last two.

Three effects shaped the kernels and can matter for other bandwidth code:

- With eight warps running, a dependent ALU instruction issued 12 to 14 cycles after the one it
  waited for (measured before the collector moved a unit from the bank outputs), so the loop
  keeps its address arithmetic to one add per chunk.
- Every instruction with a destination takes a scoreboard entry, so after six loads an ALU
  instruction waits for the oldest load. The setup is therefore done before the first loads.
- Taking a chunk costs a warp about 40 cycles (divergence, atomic and reconvergence), so it is
  done one chunk ahead and not more often than once per 24 lines.

The tests run with the default greedy-then-oldest issue. In one run of each Small kernel with
loose round-robin issue, before the collector moved a unit from the bank outputs, (CTRL mode 1) ``copy`` reached 88.6% and ``copy_pipelined`` 82.4%, with
mean rounds of 142.2 and 153.2 cycles and nothing refused. We have not traced the cause, and the
known issues list it.

Writeback and retire classes
----------------------------

.. list-table::
   :header-rows: 1

   * - Instruction
     - rclass
     - When its ``last`` writeback is sent
   * - ALU, FMA, SFU, matrix, control, CSR
     - other
     - after its result is computed (control: after the branch transfer is taken)
   * - Global or shared load
     - load
     - when every lane's data has been written back or dropped
   * - Global or shared store
     - store
     - global: when every write burst it used has its response; shared: when written
   * - Atomic, LR, SC (global or shared)
     - atomic
     - when every lane's response is back
   * - FENCE
     - other
     - when the fence has completed in the L1D

Memories held in flops
----------------------

Arrays over 4,096 bits sit behind the RAM wrapper, with these exceptions, each read by many
consumers in one cycle:

- the cache tags and valid bits (a lookup and an invalidation can meet in one cycle);
- the warp context table in dispatch, which the ALUs and the LSU read for any warp at once. It
  is held as one array per field, so that no array passes 4,096 bits (the largest is 1,024 bits
  in the Large build);
- the per-warp thread state masks and convergence barriers, which selection reads whole;
- the ALU's divide queue (two entries of 2,048 operand bits and a head, about 4,200 bits), which
  each beat writes by halves and the divider reads whole in one cycle.

The convergence barriers are the largest of these. Each warp has 16 barriers with a 32-bit
participation mask and a 32-bit arrival mask, so one partition of 16 warps holds
16 x 16 x 64 = 16,384 barrier flops (32,768 in the Large build, 8,192 in the Small build with its
8 warps). We keep them in flops for these reasons:

- an exit resolves against all 16 barriers of its warp in one cycle, and a launch clears all of
  a warp's barriers at once, which a RAM could only do with a row-valid bit per warp;
- a RAM would hold 16 rows of 1,024 bits, a quarter of the depth of the shallowest wide macro
  (64 rows of 256 bits), so its four macros would stand three-quarters empty.

Shared memory is the one array at the limit that goes on macros. A Small bank holds exactly
4,096 bits, and in flops the 32 banks were 131,072 flops, an LSU of about 727,000 cells in
``make synth`` and a layout (``make pnr-lsu``) that stopped on routing congestion even with the
banks cut to 2 KB. The wrapper's ``MACRO`` parameter places such an array on a macro whatever
its size. The pipeline registers of shared memory stay in flops (the waiting and round
registers, the data stage, the forward register, and the gather and result registers, each
about 1,000 to 1,600 bits).

Error correction (``rtl/ecc``)
------------------------------

The code of the interface specification is held in ``sct_ecc_pkg`` as named constants (the seven
row masks and the 39 columns) with encode, syndrome and bit-position functions. Two
combinational modules wrap them, and every user of the code instantiates these rather than its
own copy. They are built and proved (``make formal``, job ``ecc``), but no unit instantiates them
yet, so the register banks and shared memory still store bare words.

.. list-table:: ``sct_ecc_enc``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``data_i[31:0]``
     - in
     - the word to store
   * - ``code_o[38:0]``
     - out
     - its codeword, data in bits 31:0 and check bits c0 to c6 in bits 38:32

.. list-table:: ``sct_ecc_dec``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``code_i[38:0]``
     - in
     - a codeword as read
   * - ``data_o[31:0]``
     - out
     - the data bits, with a single-bit data error inverted
   * - ``corrected_o``
     - out
     - the syndrome equals one of the 39 columns
   * - ``uncorrectable_o``
     - out
     - the syndrome is nonzero and equals no column
   * - ``syndrome_o[6:0]``
     - out
     - the syndrome

``corrected_o`` and ``uncorrectable_o`` are never high together. The position of a corrected bit,
which only the event log needs, is computed once from the logged syndrome with the package's
position function rather than in every lane's decoder.

Placement
~~~~~~~~~

The placement below is the design of the integration, which is not yet built.

- Register file. A bank row grows from 1,024 to 1,248 bits (32 lanes of 39). The check bits of a
  row sit beside its data in a fifth column of macros, so a bank still does one access per
  cycle: 2 x 5 macros of 64 x 256 per bank on the Large build and 1 x 5 on the Small build.
- A bank write encodes its 32 lanes after the write arbitration, so there are 32 encoders per
  bank rather than per writeback port. The merge of a partial write takes the other lanes from
  the row it has read as raw 39-bit codewords, so it neither decodes nor re-encodes them. A
  first write merges with zero, and the codeword of zero is zero.
- Every bank read is decoded by 32 decoders at the bank's output, ahead of the collector units
  and of the staging register's straight path from the bank. The flags of the lanes of the
  unit's group mark the operand poisoned, and every lane's flags go to the counts and the log.
  For rs1 of a matrix instruction only the lanes of the selected half of A (lanes 0 to 15 for
  the low half, 16 to 31 for the high half) count, and a matrix instruction whose group is not
  all 32 lanes is never poisoned, because its pipe executes nothing of it.
  The read that a merge makes for itself bypasses the decoders.
- Shared memory. Each bank keeps its 7 check bits a row in a RAM beside its data macros, read
  and written in the same cycle, and placed on a macro through the wrapper's ``MACRO`` parameter
  (the Small build uses 128 of its rows).
- A word store encodes in the round register before the bank write. A sub-word store or atomic
  decodes the word it has read in D, merges or computes on the corrected word, and encodes the
  result for its write in D. A load decodes in D before the gather register and writes nothing
  back. The forward register holds the word as the round in D left it, with the flags and
  syndrome that a read of the bank would give: the word written, clean unless an injection
  flipped its bits (the syndrome is then the XOR of the flipped bits' columns), or, when the
  round did not write because its read was uncorrectable, the word as read with its flags. A
  round served from it therefore counts and logs as a read of the bank would, and a corrected
  word that D has written back is not counted again.
- One engine in shared memory writes the zero codeword, one row of all 32 banks a cycle, for the
  reset sweep and for the window of an aborted CTA before dispatch frees its granules.

Stage budget
~~~~~~~~~~~~

Each check row covers 13 or 14 data bits, so its syndrome bit is an XOR of at most 15 inputs,
four levels of XOR2. Our budget for the decode was about 250 ps at the slow corner (syndrome,
column compare and correction), after the macro's clock-to-output of about 220 ps. ``make
synth-ecc`` times the encoder and decoder alone against that budget, from ports to ports, with
ideal wires:

.. list-table::
   :header-rows: 1

   * - Output
     - Logic
     - Latest arrival
   * - Encoder ``code_o``
     - XOR of at most 14 data bits per check bit
     - 161 ps
   * - Decoder ``data_o``
     - syndrome, compare with the 32 data columns, XOR into the data bit
     - 372 ps
   * - Decoder ``corrected_o``
     - syndrome, compare with all 39 columns, OR of the matches
     - 413 ps
   * - Decoder ``uncorrectable_o``
     - the same, and a nonzero syndrome
     - 422 ps

The syndrome takes about 190 ps of these paths. The encoder fits its budget, but the decoder
misses 250 ps by 122 ps at the data and 172 ps at the flags, so a bank read is decoded about
590 to 640 ps after the clock edge. Whether the register-file read cycle can still hold the
decode and the path into the collector units and the staging register is known only from a
synthesis of the integrated collector. If it cannot, the decode takes a stage of its own after
the bank output, which adds a cycle to every collection, and the FMA busy targets must then still
be met. Only the flags need the whole compare, so they can also be registered a cycle after the
corrected data if the data path fits and the flags do not.
