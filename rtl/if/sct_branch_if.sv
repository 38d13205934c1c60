// Control instruction outcomes from the ALU to convergence.
interface sct_branch_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic             valid;
  logic             ready;
  lwarp_id_t        warp;
  ctrl_kind_e       kind;
  word_t            pc;
  lane_mask_t       mask;  // the group that executed it
  lane_mask_t       taken;
  warp_data_t       target;  // per-lane target of a taken branch or jump
  logic       [3:0] barrier;

  modport alu(output valid, warp, kind, pc, mask, taken, target, barrier, input ready);
  modport converge(input valid, warp, kind, pc, mask, taken, target, barrier, output ready);

endinterface
