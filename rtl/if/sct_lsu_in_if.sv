// One collected memory instruction moving from a staging register into the LSU, all 32 lanes.
interface sct_lsu_in_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic       valid;
  logic       ready;
  lwarp_id_t  warp;
  uop_t       uop;
  word_t      pc;
  lane_mask_t mask;
  logic       replay;
  mem_seq_t   seq;
  warp_data_t a;  // rs1, the addresses
  warp_data_t b;  // rs2, the store or atomic data

  modport opc(output valid, warp, uop, pc, mask, replay, seq, a, b, input ready);
  modport lsu(input valid, warp, uop, pc, mask, replay, seq, a, b, output ready);

endinterface
