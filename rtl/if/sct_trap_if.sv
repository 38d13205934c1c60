// A trap report from a unit to dispatch.
interface sct_trap_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic       valid;
  warp_id_t   warp;
  lane_mask_t mask;
  word_t      pc;
  cause_e     cause;

  modport source(output valid, warp, mask, pc, cause);
  modport dispatch(input valid, warp, mask, pc, cause);

endinterface
