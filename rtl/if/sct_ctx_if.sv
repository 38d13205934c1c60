// Per-warp launch context read by the ALU (ID reads) and the LSU (shared window).
interface sct_ctx_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  warp_ctx_t ctx[NUM_WARPS];

  modport provider(output ctx);
  modport reader(input ctx);

endinterface
