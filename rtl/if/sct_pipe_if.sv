// One collected instruction moving from a staging register into a pipe, 16 lanes a beat.
interface sct_pipe_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic       valid;
  logic       ready;
  logic       beat;  // 0 carries lanes 0..15, 1 carries lanes 16..31
  pipe_head_t head;
  fma_route_t route;  // FMA pipe only, decoded from func at staging
  half_data_t a;  // rs1
  half_data_t b;  // rs2
  half_data_t c;  // rs3

  modport opc(output valid, beat, head, route, a, b, c, input ready);
  modport pipe(input valid, beat, head, route, a, b, c, output ready);

endinterface
