// One collected matrix instruction moving from its staging register into the MMA pipe, whole rows.
interface sct_mma_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic       valid;
  logic       ready;
  pipe_head_t head;
  warp_data_t a;  // rs1, tile A
  warp_data_t b;  // rs2, tile B
  warp_data_t c;  // rd read as the third source, tile C

  modport opc(output valid, head, a, b, c, input ready);
  modport pipe(input valid, head, a, b, c, output ready);

endinterface
