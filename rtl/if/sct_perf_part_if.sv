// Counter strobes of one partition, each driven by the unit that sees it.
interface sct_perf_part_if;

  logic issued;  // sched
  logic stall_scoreboard;  // sched, no issue and every buffered head waits on its scoreboard
  logic stall_empty;  // sched, no issue and no buffered instruction with work in flight
  logic alu_busy;  // alu
  logic fma_busy;  // fma
  logic sfu_busy;  // sfu
  logic mma_busy;  // mma
  logic bank_conflict;  // opc

  modport sched(output issued, stall_scoreboard, stall_empty);
  modport alu(output alu_busy);
  modport fma(output fma_busy);
  modport sfu(output sfu_busy);
  modport mma(output mma_busy);
  modport opc(output bank_conflict);
  modport regs(
      input issued, stall_scoreboard, stall_empty, alu_busy, fma_busy, sfu_busy, mma_busy,
      bank_conflict
  );

endinterface
