// Types and per-lane functions of the integer pipe.
package sct_alu_pkg;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  // Instruction fields that travel with every beat.
  typedef struct packed {
    lwarp_id_t  warp;
    alu_func_e  func;
    word_t      pc;
    word_t      imm;
    lane_mask_t mask;
    reg_t       rd;
    logic       rd_we;
    logic       use_imm;
    reg_t       rs1;
    logic [7:0] fcsr;
  } alu_head_t;

  // One lane between stages. res is the result, or the target of a branch or jump.
  typedef struct packed {
    word_t res;
    logic  taken;
    word_t a;
    word_t b;
  } alu_lane_t;

  typedef alu_lane_t [HALF_LANES-1:0] alu_half_t;
  typedef alu_lane_t [WARP_SIZE-1:0] alu_warp_t;

  // FUNCTION CLASSES
  function automatic logic is_mul(input alu_func_e func);
    return func inside {ALU_MUL, ALU_MULH, ALU_MULHSU, ALU_MULHU};
  endfunction

  function automatic logic is_div(input alu_func_e func);
    return func inside {ALU_DIV, ALU_DIVU, ALU_REM, ALU_REMU};
  endfunction

  function automatic logic is_branch(input alu_func_e func);
    return func inside {ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU};
  endfunction

  function automatic logic is_jump(input alu_func_e func);
    return func inside {ALU_JAL, ALU_JALR};
  endfunction

  function automatic logic is_ctrl(input alu_func_e func);
    return is_branch(func) || is_jump(func) ||
        func inside {ALU_CB_ADD, ALU_CB_WAIT, ALU_YIELD, ALU_EXIT, ALU_BAR_SYNC};
  endfunction

  function automatic logic is_csr(input alu_func_e func);
    return func inside {ALU_CSRRW, ALU_CSRRS, ALU_CSRRC};
  endfunction

  function automatic ctrl_kind_e ctrl_kind(input alu_func_e func);
    case (func)
      ALU_JAL, ALU_JALR: return CTRL_JUMP;
      ALU_CB_ADD:        return CTRL_CB_ADD;
      ALU_CB_WAIT:       return CTRL_CB_WAIT;
      ALU_YIELD:         return CTRL_YIELD;
      ALU_EXIT:          return CTRL_EXIT;
      ALU_BAR_SYNC:      return CTRL_BAR_SYNC;
      default:           return CTRL_BRANCH;
    endcase
  endfunction

  // CSR READ
  function automatic logic [7:0] csr_old(input logic [11:0] csr, input logic [7:0] fcsr);
    case (csr)
      CSR_FFLAGS: return {3'd0, fcsr[4:0]};
      CSR_FRM:    return {5'd0, fcsr[7:5]};
      default:    return fcsr;
    endcase
  endfunction

  // ID READ
  function automatic word_t id_value(input logic [11:0] sel, input word_t cta,
                                     input logic [10:0] cta_threads, input logic [4:0] warp_in_cta,
                                     input word_t param, input logic [4:0] lane);
    logic [10:0] warps;
    warps = (cta_threads + 11'd31) >> 5;
    case (sel)
      ID_LANE:      return word_t'(lane);
      ID_THREAD:    return word_t'({warp_in_cta, lane});
      ID_WARP:      return word_t'(warp_in_cta);
      ID_CTA:       return cta;
      ID_CTA_SIZE:  return word_t'(cta_threads);
      ID_PARAM:     return param;
      ID_NUM_WARPS: return word_t'(warps);
      default:      return '0;
    endcase
  endfunction

  // INPUT SELECT
  // Selects of the input stage, decoded once per beat from func and use_imm.
  typedef struct packed {
    logic add_reg;
    logic add_imm;
    logic sub_reg;
    logic sub_imm;
    logic sll;
    logic srl;
    logic sra;
    logic slt_reg;
    logic slt_imm;
    logic sltu_reg;
    logic sltu_imm;
    logic logic_xor;
    logic logic_or;
    logic logic_and;
    logic lui;
    logic pc_imm;
    logic jalr;
    logic id;
    logic csr;
    logic beq;
    logic bne;
    logic blt;
    logic bge;
    logic bltu;
    logic bgeu;
    logic jump;
  } alu_select_t;

  function automatic alu_select_t select_of(input alu_func_e func, input logic use_imm);
    alu_select_t sel;
    sel.add_reg   = func == ALU_ADD && !use_imm;
    sel.add_imm   = func == ALU_ADD && use_imm;
    sel.sub_reg   = func == ALU_SUB && !use_imm;
    sel.sub_imm   = func == ALU_SUB && use_imm;
    sel.sll       = func == ALU_SLL;
    sel.srl       = func == ALU_SRL;
    sel.sra       = func == ALU_SRA;
    sel.slt_reg   = func == ALU_SLT && !use_imm;
    sel.slt_imm   = func == ALU_SLT && use_imm;
    sel.sltu_reg  = func == ALU_SLTU && !use_imm;
    sel.sltu_imm  = func == ALU_SLTU && use_imm;
    sel.logic_xor = func == ALU_XOR;
    sel.logic_or  = func == ALU_OR;
    sel.logic_and = func == ALU_AND;
    sel.lui       = func == ALU_LUI;
    sel.pc_imm    = func inside {ALU_AUIPC, ALU_JAL} || is_branch(func);
    sel.jalr      = func == ALU_JALR;
    sel.id        = func == ALU_ID;
    sel.csr       = is_csr(func);
    sel.beq       = func == ALU_BEQ;
    sel.bne       = func == ALU_BNE;
    sel.blt       = func == ALU_BLT;
    sel.bge       = func == ALU_BGE;
    sel.bltu      = func == ALU_BLTU;
    sel.bgeu      = func == ALU_BGEU;
    sel.jump      = is_jump(func);
    return sel;
  endfunction

  // LANE EXECUTE
  // Results of the single-cycle functions, the branch outcome and the target of one lane.
  // pc_imm, id and csr are worked out once per beat.
  //
  // Every sum and difference takes its operands straight from a, b and imm, and the function
  // picks among them only at the end, so the decode and its fan-out stay off the carry chains.
  function automatic alu_lane_t lane_exec(input alu_select_t sel, input logic use_imm,
                                          input word_t imm, input word_t a, input word_t b,
                                          input word_t pc_imm, input word_t id, input word_t csr);
    alu_lane_t       lane;
    word_t           op_b;
    logic      [4:0] shift;
    word_t           sum_reg;
    word_t           sum_imm;
    word_t           diff_reg;
    word_t           diff_imm;
    logic            lt_reg;
    logic            lt_imm;
    logic            ltu_reg;
    logic            ltu_imm;
    logic            equal;

    op_b = use_imm ? imm : b;
    shift = op_b[4:0];

    // Sums and differences
    sum_reg = a + b;
    sum_imm = a + imm;
    diff_reg = a - b;
    diff_imm = a - imm;

    // Compares
    lt_reg = $signed(a) < $signed(b);
    lt_imm = $signed(a) < $signed(imm);
    ltu_reg = a < b;
    ltu_imm = a < imm;
    equal = a == b;

    // Result select
    lane.res = {32{sel.add_reg}} & sum_reg;
    lane.res |= {32{sel.add_imm}} & sum_imm;
    lane.res |= {32{sel.sub_reg}} & diff_reg;
    lane.res |= {32{sel.sub_imm}} & diff_imm;
    lane.res |= {32{sel.sll}} & (a << shift);
    lane.res |= {32{sel.srl}} & (a >> shift);
    lane.res |= {32{sel.sra}} & word_t'($signed(a) >>> shift);
    lane.res |= {32{sel.logic_xor}} & (a ^ op_b);
    lane.res |= {32{sel.logic_or}} & (a | op_b);
    lane.res |= {32{sel.logic_and}} & (a & op_b);
    lane.res |= {32{sel.lui}} & imm;
    lane.res |= {32{sel.pc_imm}} & pc_imm;
    lane.res |= {32{sel.jalr}} & {sum_imm[31:1], 1'b0};
    lane.res |= {32{sel.id}} & id;
    lane.res |= {32{sel.csr}} & csr;
    lane.res[0] |= sel.slt_reg && lt_reg;
    lane.res[0] |= sel.slt_imm && lt_imm;
    lane.res[0] |= sel.sltu_reg && ltu_reg;
    lane.res[0] |= sel.sltu_imm && ltu_imm;

    // Branch outcome
    lane.taken = (sel.beq && equal) || (sel.bne && !equal) || (sel.blt && lt_reg) ||
        (sel.bge && !lt_reg) || (sel.bltu && ltu_reg) || (sel.bgeu && !ltu_reg) || sel.jump;

    lane.a = a;
    lane.b = b;
    return lane;
  endfunction

endpackage
