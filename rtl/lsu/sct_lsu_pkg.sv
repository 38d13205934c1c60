// Types shared by the LSU's check and line request stages.
package sct_lsu_pkg;

  typedef enum logic [2:0] {
    OP_GLOAD  = 3'd0,
    OP_GSTORE = 3'd1,
    OP_GATOM  = 3'd2,
    OP_SHARED = 3'd3,
    OP_FENCE  = 3'd4
  } op_class_e;

  typedef enum logic [1:0] {
    Q_LINE   = 2'd0,
    Q_ACCEPT = 2'd1,  // handed to shared memory or the fence queue, or retired
    Q_RETIRE = 2'd2,  // every lane trapped
    Q_REFUSE = 2'd3   // refused before anything of it is recorded
  } q_kind_e;

  // UNITS OF THE LSU
  localparam int unsigned LSU_UNITS = 2;
  localparam int unsigned UNIT_BANK = 0;  // shared memory
  localparam int unsigned UNIT_SLOT = 1;  // atomic slots

endpackage
