// Next PC and group of a warp from convergence to fetch.
interface sct_redirect_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic       valid;
  lwarp_id_t  warp;
  word_t      pc;
  lane_mask_t mask;

  modport converge(output valid, warp, pc, mask);
  modport fetch(input valid, warp, pc, mask);

endinterface
