#include "sct.inc"

// Coalesced copy of COPY_BYTES by each of COPY_CTAS CTAs, 1 MB by one CTA unless the including
// kernel sets them. The copy is cut into chunks of CHUNK_LINES lines. Each warp starts on the
// chunk of its own index and takes the next ones from a counter of its CTA with a global
// atomic, so the warps all run until the last chunk and finish together. COPY_DEPTH registers
// rotate: each is stored and then loaded with the line COPY_DEPTH ahead, so a store waits
// only for the oldest load of its warp. With the default depth of eight the scoreboard holds
// a warp's seventh load until its oldest one has returned.
#ifndef COPY_CTAS
#define COPY_CTAS 1
#endif
#ifndef COPY_DEPTH
#define COPY_DEPTH 8
#endif
#ifndef CHUNK_LINES
#define CHUNK_LINES 32
#endif
#ifndef COPY_BYTES
#define COPY_BYTES 1048576
#endif
#define COPY_THREADS 256
#define COPY_WARPS (COPY_THREADS / 32)
#define LINE 128
#define CHUNK (CHUNK_LINES * LINE)
#define BIAS (CHUNK / 2)
#define DISTANCE (COPY_BYTES * COPY_CTAS)

#if COPY_DEPTH == 6
#define DATA_REGISTERS a1, a2, a3, a4, ra, sp
#else
#define DATA_REGISTERS a1, a2, a3, a4, ra, sp, gp, tp
#endif

  .if COPY_BYTES % CHUNK || COPY_BYTES < COPY_WARPS * CHUNK || CHUNK_LINES % COPY_DEPTH
  .error "the copy must be a whole number of chunks, at least one per warp"
  .endif

  // COPY_DEPTH lines of one chunk, stored from the lines before them when a store base is given
  .macro move_lines store_base, store_offset, load_offset
  .set line, 0
  .irp data, DATA_REGISTERS
  .ifnb \store_base
  sw \data, \store_offset + line * LINE(\store_base)
  .endif
  lw \data, \load_offset + line * LINE(s0)
  .set line, line + 1
  .endr
  .endm

  .macro store_lines base, offset
  .set line, 0
  .irp data, DATA_REGISTERS
  sw \data, \offset + line * LINE(\base)
  .set line, line + 1
  .endr
  .endm

  // Lane 0 alone takes a chunk, so the counter sees one request per warp (a0 is the chunk size
  // in lane 0 and zero elsewhere). Offsets are counted from the end of the CTA's bytes, so a
  // chunk is valid while its offset is negative. Each chunk is taken one chunk ahead, so the
  // atomic's round trip is hidden behind the loads in flight.
  .macro take_chunk rd
  cb.add 0
  beqz a0, 1f
  amoadd.w \rd, a0, (a5)
1:
  cb.wait 0
  .endm

  .section .text.kernel
  .globl kernel
kernel:
  // Every address is formed before the first loads, because an ALU result needs a scoreboard
  // entry and would wait for the oldest load once six are in flight.
  sct.id t0, SCT_ID_CTA
  sct.id t1, SCT_ID_WARP
  sct.id a0, SCT_ID_LANE
  li t2, COPY_BYTES
  li s0, CHUNK
  slli a2, t0, 7
  mul t0, t0, t2
  mul t1, t1, s0
  slli a1, a0, 2
  la s1, source + BIAS
  la a5, counters
  add s1, s1, a1
  add a5, a5, a2
  add s1, s1, t0
  seqz a0, a0
  mul a0, a0, s0
  add s0, s1, t1
  li t1, COPY_BYTES
  add s1, s1, t1
  li t2, DISTANCE
  add t0, s0, t2

  // First chunk, the warp's own
  move_lines , 0, -BIAS
  take_chunk t1
  j 3f

  // Next chunks
2:
  shfl.idx t1, t1, zero
  bgez t1, 4f
  add s0, s1, t1
  take_chunk t1
  move_lines t0, (CHUNK_LINES - COPY_DEPTH) * LINE - BIAS, -BIAS
  add t0, s0, t2
3:
  .set group, 1
  .rept CHUNK_LINES / COPY_DEPTH - 1
  move_lines t0, (group - 1) * COPY_DEPTH * LINE - BIAS, group * COPY_DEPTH * LINE - BIAS
  .set group, group + 1
  .endr
  j 2b

  // Last lines
4:
  store_lines t0, (CHUNK_LINES - COPY_DEPTH) * LINE - BIAS
  exit

  .data
  .align 7
counters:
  .rept COPY_CTAS
  .word COPY_WARPS * CHUNK - COPY_BYTES
  .balign LINE
  .endr

  .bss
  .align 7
source:
  .space COPY_BYTES * COPY_CTAS
destination:
  .space COPY_BYTES * COPY_CTAS

  sct_fill source, COPY_BYTES * COPY_CTAS, 17
  .set cta, 0
  .rept COPY_CTAS
  sct_launch kernel, cta, COPY_THREADS, 32
  sct_expect_done cta, 0
  .set cta, cta + 1
  .endr
  sct_perf_copy 900
