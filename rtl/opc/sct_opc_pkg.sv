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
    lwarp_id_t  warp;
    uop_t       uop;
    word_t      pc;
    lane_mask_t mask;
    logic       replay;
    mem_seq_t   seq;
    logic [7:0] fcsr;
  } opc_head_t;

  // HEAD AS THE PIPES SEE IT
  /* verilator lint_off UNUSEDSIGNAL */
  // The pipes drop the sequence number
  function automatic pipe_head_t pipe_head_of(input opc_head_t head);
    pipe_head_t view;
    view.warp   = head.warp;
    view.uop    = head.uop;
    view.pc     = head.pc;
    view.mask   = head.mask;
    view.replay = head.replay;
    view.fcsr   = head.fcsr;
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The sequence number is read by the LSU only, so it is left 0 here.
  function automatic opc_head_t opc_head_of(input pipe_head_t view);
    opc_head_t head;
    head.warp   = view.warp;
    head.uop    = view.uop;
    head.pc     = view.pc;
    head.mask   = view.mask;
    head.replay = view.replay;
    head.seq    = '0;
    head.fcsr   = view.fcsr;
    return head;
  endfunction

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
