// Issue from a scheduler into a collector unit it has chosen, and the unit and divide credits back.
interface sct_issue_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic                    valid;
  cu_id_t                  cu;
  lwarp_id_t               warp;
  uop_t                    uop;
  word_t                   pc;
  lane_mask_t              mask;
  logic                    replay;
  mem_seq_t                seq;  // memory instructions only
  logic       [       7:0] fcsr;
  logic       [NUM_CU-1:0] collected;  // unit moved its operands to a staging register and is free
  logic                    div_start;  // divider took a queued divide, one credit back

  modport sched(
      output valid, cu, warp, uop, pc, mask, replay, seq, fcsr,
      input collected, div_start
  );
  modport opc(input valid, cu, warp, uop, pc, mask, replay, seq, fcsr, output collected);
  modport alu(output div_start);

endinterface
