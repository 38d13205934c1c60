// Types shared by the operand collector's modules.
package sct_opc_pkg;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned NUM_OPS = 3;  // a, b, c
  localparam int unsigned NUM_WB = 5;  // alu, fma, sfu, lsu, mma
  localparam int unsigned NUM_PIPES = 5;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned REG_SLOTS = 64;  // fp bit and 5-bit number

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [RF_ROW_W-1:0] row_t;

  // Everything of an instruction but its operands.
  typedef struct packed {
    pipe_head_t instr;
    mem_seq_t   seq;
  } opc_head_t;

  // Register slot n of local warp l sits in bank (n + l) mod 4.
  function automatic bank_t bank_of(input bank_t warp_low, input bank_t num_low);
    return warp_low + num_low;
  endfunction

  function automatic row_t row_of(input logic [GRANULE_W-1:0] base, input reg_t rd);
    logic [GRANULE_W-1:0] granule;
    granule = base + GRANULE_W'(rd.num[4:2]);
    return {granule, rd.fp};
  endfunction

  function automatic logic is_x0(input reg_t rd);
    return !rd.fp && rd.num == '0;
  endfunction

endpackage
