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

  // LANE EXECUTE
  // Results of the single-cycle functions, the branch outcome and the target of one lane.
  // pc_imm, id and csr are worked out once per beat.
  function automatic alu_lane_t lane_exec(input alu_func_e func, input logic use_imm,
                                          input word_t imm, input word_t a, input word_t b,
                                          input word_t pc_imm, input word_t id, input word_t csr);
    alu_lane_t lane;
    word_t     op_b;
    word_t     cmp_b;
    logic      lt;
    logic      ltu;

    op_b       = use_imm ? imm : b;
    cmp_b      = is_branch(func) ? b : op_b;
    lt         = $signed(a) < $signed(cmp_b);
    ltu        = a < cmp_b;

    lane.a     = a;
    lane.b     = b;
    lane.taken = 1'b0;
    case (func)
      ALU_ADD:                         lane.res = a + op_b;
      ALU_SUB:                         lane.res = a - op_b;
      ALU_SLL:                         lane.res = a << op_b[4:0];
      ALU_SLT:                         lane.res = word_t'(lt);
      ALU_SLTU:                        lane.res = word_t'(ltu);
      ALU_XOR:                         lane.res = a ^ op_b;
      ALU_SRL:                         lane.res = a >> op_b[4:0];
      ALU_SRA:                         lane.res = word_t'($signed(a) >>> op_b[4:0]);
      ALU_OR:                          lane.res = a | op_b;
      ALU_AND:                         lane.res = a & op_b;
      ALU_LUI:                         lane.res = imm;
      ALU_AUIPC:                       lane.res = pc_imm;
      ALU_BEQ: begin
        lane.res   = pc_imm;
        lane.taken = a == b;
      end
      ALU_BNE: begin
        lane.res   = pc_imm;
        lane.taken = a != b;
      end
      ALU_BLT: begin
        lane.res   = pc_imm;
        lane.taken = lt;
      end
      ALU_BGE: begin
        lane.res   = pc_imm;
        lane.taken = !lt;
      end
      ALU_BLTU: begin
        lane.res   = pc_imm;
        lane.taken = ltu;
      end
      ALU_BGEU: begin
        lane.res   = pc_imm;
        lane.taken = !ltu;
      end
      ALU_JAL: begin
        lane.res   = pc_imm;
        lane.taken = 1'b1;
      end
      ALU_JALR: begin
        lane.res   = (a + imm) & ~32'd1;
        lane.taken = 1'b1;
      end
      ALU_ID:                          lane.res = id;
      ALU_CSRRW, ALU_CSRRS, ALU_CSRRC: lane.res = csr;
      default:                         lane.res = '0;
    endcase
    return lane;
  endfunction

endpackage
