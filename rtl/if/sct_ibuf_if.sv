// Instruction buffer heads of one partition, popped by its scheduler.
interface sct_ibuf_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic        head_valid[WARPS_PER_PARTITION];
  ibuf_entry_t head      [WARPS_PER_PARTITION];
  logic        pop;
  lwarp_id_t   pop_warp;

  modport fetch(output head_valid, head, input pop, pop_warp);
  modport sched(input head_valid, head, output pop, pop_warp);

endinterface
