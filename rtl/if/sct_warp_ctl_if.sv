// Warp launch and abort from dispatch to the units that keep warp state.
interface sct_warp_ctl_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic                       init_valid;
  warp_id_t                   init_warp;
  logic       [NUM_WARPS-1:0] init_onehot;  // init_warp decoded, for the issue logic
  word_t                      init_pc;
  lane_mask_t                 init_mask;
  logic       [          6:0] init_regs;  // registers per thread
  logic       [GRANULE_W-1:0] init_reg_base;
  logic       [NUM_WARPS-1:0] abort;  // held from the trap until the slot is launched again

  modport dispatch(
      output init_valid, init_warp, init_onehot, init_pc, init_mask, init_regs, init_reg_base, abort
  );
  modport unit(
      input init_valid, init_warp, init_onehot, init_pc, init_mask, init_regs, init_reg_base, abort
  );

endinterface
