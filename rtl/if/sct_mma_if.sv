// One collected matrix instruction moving from its staging register into the MMA pipe, whole rows.
interface sct_mma_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic       valid;
  logic       ready;
  lwarp_id_t  warp;
  uop_t       uop;
  word_t      pc;
  lane_mask_t mask;
  logic       replay;
  logic [7:0] fcsr;
  warp_data_t a;  // rs1, tile A
  warp_data_t b;  // rs2, tile B
  warp_data_t c;  // rd read as the third source, tile C

  modport opc(output valid, warp, uop, pc, mask, replay, fcsr, a, b, c, input ready);
  modport pipe(input valid, warp, uop, pc, mask, replay, fcsr, a, b, c, output ready);

endinterface
