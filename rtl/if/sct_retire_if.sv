// Retirements of one partition after their register write has landed, one slot per writeback port.
interface sct_retire_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned PORTS = 5;

  logic                valid  [PORTS];
  lwarp_id_t           warp   [PORTS];
  reg_t                rd     [PORTS];
  logic                rd_we  [PORTS];
  retire_class_e       rclass [PORTS];
  logic          [4:0] fflags [PORTS];
  logic                fcsr_we[PORTS];
  logic          [7:0] fcsr   [PORTS];

  modport opc(output valid, warp, rd, rd_we, rclass, fflags, fcsr_we, fcsr);
  modport sched(input valid, warp, rd, rd_we, rclass, fflags, fcsr_we, fcsr);

endinterface
