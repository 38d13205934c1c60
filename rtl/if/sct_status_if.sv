// Residency, idle state and the last trap, from dispatch to the APB block.
interface sct_status_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic  [4:0] resident_ctas;
  logic  [5:0] resident_warps;
  logic        idle;
  logic        trap_valid;  // one-cycle pulse when a trap report is sent
  done_t       trap;

  modport dispatch(output resident_ctas, resident_warps, idle, trap_valid, trap);
  modport regs(input resident_ctas, resident_warps, idle, trap_valid, trap);

endinterface
