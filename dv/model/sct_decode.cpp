#include "sct_decode.h"

#include <cstdio>

namespace sct {

namespace {

// MAJOR OPCODES
constexpr uint32_t kOpLoad = 0x03;
constexpr uint32_t kOpLoadFp = 0x07;
constexpr uint32_t kOpCustom0 = 0x0B;
constexpr uint32_t kOpMiscMem = 0x0F;
constexpr uint32_t kOpImm = 0x13;
constexpr uint32_t kOpAuipc = 0x17;
constexpr uint32_t kOpStore = 0x23;
constexpr uint32_t kOpStoreFp = 0x27;
constexpr uint32_t kOpCustom1 = 0x2B;
constexpr uint32_t kOpAmo = 0x2F;
constexpr uint32_t kOpReg = 0x33;
constexpr uint32_t kOpLui = 0x37;
constexpr uint32_t kOpMadd = 0x43;
constexpr uint32_t kOpMsub = 0x47;
constexpr uint32_t kOpNmsub = 0x4B;
constexpr uint32_t kOpNmadd = 0x4F;
constexpr uint32_t kOpFp = 0x53;
constexpr uint32_t kOpCustom2 = 0x5B;
constexpr uint32_t kOpBranch = 0x63;
constexpr uint32_t kOpCustom3 = 0x7B;
constexpr uint32_t kOpJalr = 0x67;
constexpr uint32_t kOpJal = 0x6F;
constexpr uint32_t kOpSystem = 0x73;

int32_t imm_i(uint32_t raw) { return static_cast<int32_t>(raw) >> 20; }
int32_t imm_s(uint32_t raw) {
  return (static_cast<int32_t>(raw & 0xFE000000u) >> 20) | static_cast<int32_t>((raw >> 7) & 0x1F);
}
int32_t imm_b(uint32_t raw) {
  int32_t value = (static_cast<int32_t>(raw & 0x80000000u) >> 19) |
                  static_cast<int32_t>(((raw >> 7) & 1) << 11) |
                  static_cast<int32_t>(((raw >> 25) & 0x3F) << 5) |
                  static_cast<int32_t>(((raw >> 8) & 0xF) << 1);
  return value;
}
int32_t imm_j(uint32_t raw) {
  int32_t value = (static_cast<int32_t>(raw & 0x80000000u) >> 11) |
                  static_cast<int32_t>(raw & 0xFF000u) |
                  static_cast<int32_t>(((raw >> 20) & 1) << 11) |
                  static_cast<int32_t>(((raw >> 21) & 0x3FF) << 1);
  return value;
}

void set(Insn& insn, Op op, RegKind rd, RegKind rs1, RegKind rs2, RegKind rs3 = RegKind::NONE) {
  insn.op = op;
  insn.rd_kind = rd;
  insn.rs1_kind = rs1;
  insn.rs2_kind = rs2;
  insn.rs3_kind = rs3;
}

bool valid_static_rm(uint32_t rm) { return rm <= 4 || rm == 7; }

int amo_from_funct5(uint32_t funct5) {
  switch (funct5) {
    case 0x00: return AMO_ADD;
    case 0x01: return AMO_SWAP;
    case 0x02: return AMO_LR;
    case 0x03: return AMO_SC;
    case 0x04: return AMO_XOR;
    case 0x08: return AMO_OR;
    case 0x0C: return AMO_AND;
    case 0x10: return AMO_MIN;
    case 0x14: return AMO_MAX;
    case 0x18: return AMO_MINU;
    case 0x1C: return AMO_MAXU;
    default: return -1;
  }
}

void decode_custom0(Insn& insn) {
  uint32_t raw = insn.raw;
  uint32_t funct3 = (raw >> 12) & 7;
  uint32_t imm = (raw >> 20) & 0xFFF;
  const RegKind none = RegKind::NONE;
  const RegKind x = RegKind::X;
  const RegKind f = RegKind::F;
  insn.imm = static_cast<int32_t>(imm);
  switch (funct3) {
    case 0:
      if (insn.rs1 == 0 && imm <= 6) set(insn, Op::SCT_ID, x, none, none);
      break;
    case 1:
      if (insn.rd != 0 || insn.rs1 != 0) break;
      if (imm <= 0x00F) set(insn, Op::CB_ADD, none, none, none);
      else if (imm >= 0x100 && imm <= 0x10F) set(insn, Op::CB_WAIT, none, none, none);
      else if (imm == 0x200) set(insn, Op::YIELD, none, none, none);
      else if (imm == 0x300) set(insn, Op::EXIT, none, none, none);
      else if (imm == 0x400) set(insn, Op::BAR_SYNC, none, none, none);
      insn.imm = static_cast<int32_t>(imm & 0xF);
      break;
    case 2:
      if (imm == 0) set(insn, Op::VOTE_ALL, x, x, none);
      else if (imm == 1) set(insn, Op::VOTE_ANY, x, x, none);
      else if (imm == 2) set(insn, Op::VOTE_UNI, x, x, none);
      else if (imm == 3) set(insn, Op::BALLOT, x, x, none);
      break;
    case 3: {
      uint32_t funct7 = raw >> 25;
      if (funct7 == 0) set(insn, Op::SHFL_IDX, x, x, x);
      else if (funct7 == 1) set(insn, Op::SHFL_UP, x, x, x);
      else if (funct7 == 2) set(insn, Op::SHFL_DOWN, x, x, x);
      else if (funct7 == 3) set(insn, Op::SHFL_XOR, x, x, x);
      break;
    }
    case 4:
      if (imm <= 5) {
        set(insn, Op::SFU, f, f, none);
        insn.sfu = static_cast<uint8_t>(imm);
      }
      break;
    default:
      break;
  }
}

void decode_packed(Insn& insn) {
  uint32_t raw = insn.raw;
  uint32_t funct5 = raw >> 27;
  uint32_t funct3 = (raw >> 12) & 7;
  const RegKind none = RegKind::NONE;
  const RegKind x = RegKind::X;
  const RegKind f = RegKind::F;
  insn.bf16 = ((raw >> 25) & 1) != 0;
  if ((raw >> 26) & 1) {
    if (funct5 >> 1 == 0 && valid_static_rm(funct3)) {
      set(insn, Op::MMA, f, f, f, f);
      insn.rs3 = insn.rd;  // C is read from the destination
      insn.upper_half = (funct5 & 1) != 0;
      insn.uses_rm = true;
    }
    return;
  }
  bool rm_ok = valid_static_rm(funct3);
  auto packed = [&](PackedOp op, RegKind rd, RegKind rs2) {
    set(insn, Op::PACKED, rd, f, rs2);
    insn.packed = op;
  };
  switch (funct5) {
    case 0x00: if (rm_ok) packed(PackedOp::FADD, f, f); insn.uses_rm = true; break;
    case 0x01: if (rm_ok) packed(PackedOp::FSUB, f, f); insn.uses_rm = true; break;
    case 0x02: if (rm_ok) packed(PackedOp::FMUL, f, f); insn.uses_rm = true; break;
    case 0x04:
      if (funct3 == 0) packed(PackedOp::FSGNJ, f, f);
      else if (funct3 == 1) packed(PackedOp::FSGNJN, f, f);
      else if (funct3 == 2) packed(PackedOp::FSGNJX, f, f);
      break;
    case 0x05:
      if (funct3 == 0) packed(PackedOp::FMIN, f, f);
      else if (funct3 == 1) packed(PackedOp::FMAX, f, f);
      break;
    case 0x08: if (rm_ok) packed(PackedOp::NARROW, f, f); insn.uses_rm = true; break;
    case 0x09: if (funct3 == 0 && insn.rs2 <= 1) packed(PackedOp::WIDEN, f, none); break;
    case 0x14:
      if (funct3 == 0) packed(PackedOp::FLE, x, f);
      else if (funct3 == 1) packed(PackedOp::FLT, x, f);
      else if (funct3 == 2) packed(PackedOp::FEQ, x, f);
      break;
    case 0x18: case 0x19: case 0x1A: case 0x1B: {
      static const PackedOp fused[4] = {PackedOp::FMADD, PackedOp::FMSUB, PackedOp::FNMSUB, PackedOp::FNMADD};
      if (rm_ok) {
        packed(fused[funct5 & 3], f, f);
        insn.rs3_kind = f;  // the destination is the addend
        insn.rs3 = insn.rd;
      }
      insn.uses_rm = true;
      break;
    }
    default:
      break;
  }
  if (insn.op == Op::ILLEGAL) insn.uses_rm = false;
}

}  // namespace

Insn decode(uint32_t raw) {
  Insn insn;
  insn.raw = raw;
  insn.rd = (raw >> 7) & 0x1F;
  insn.rs1 = (raw >> 15) & 0x1F;
  insn.rs2 = (raw >> 20) & 0x1F;
  insn.rs3 = (raw >> 27) & 0x1F;
  insn.rm = (raw >> 12) & 7;
  uint32_t opcode = raw & 0x7F;
  uint32_t funct3 = (raw >> 12) & 7;
  uint32_t funct7 = raw >> 25;
  const RegKind none = RegKind::NONE;
  const RegKind x = RegKind::X;
  const RegKind f = RegKind::F;

  switch (opcode) {
    case kOpLui:
      set(insn, Op::LUI, x, none, none);
      insn.imm = static_cast<int32_t>(raw & 0xFFFFF000u);
      break;
    case kOpAuipc:
      set(insn, Op::AUIPC, x, none, none);
      insn.imm = static_cast<int32_t>(raw & 0xFFFFF000u);
      break;
    case kOpJal:
      set(insn, Op::JAL, x, none, none);
      insn.imm = imm_j(raw);
      break;
    case kOpJalr:
      if (funct3 == 0) set(insn, Op::JALR, x, x, none);
      insn.imm = imm_i(raw);
      break;
    case kOpBranch: {
      static const Op ops[8] = {Op::BEQ, Op::BNE, Op::ILLEGAL, Op::ILLEGAL,
                                Op::BLT, Op::BGE, Op::BLTU, Op::BGEU};
      if (ops[funct3] != Op::ILLEGAL) set(insn, ops[funct3], none, x, x);
      insn.imm = imm_b(raw);
      break;
    }
    case kOpLoad: {
      static const Op ops[8] = {Op::LB, Op::LH, Op::LW, Op::ILLEGAL,
                                Op::LBU, Op::LHU, Op::ILLEGAL, Op::ILLEGAL};
      static const uint8_t sizes[8] = {1, 2, 4, 0, 1, 2, 0, 0};
      if (ops[funct3] != Op::ILLEGAL) set(insn, ops[funct3], x, x, none);
      insn.size = sizes[funct3];
      insn.sign_ext = funct3 < 3;
      insn.imm = imm_i(raw);
      break;
    }
    case kOpStore: {
      static const Op ops[8] = {Op::SB, Op::SH, Op::SW, Op::ILLEGAL,
                                Op::ILLEGAL, Op::ILLEGAL, Op::ILLEGAL, Op::ILLEGAL};
      if (ops[funct3] != Op::ILLEGAL) set(insn, ops[funct3], none, x, x);
      insn.size = static_cast<uint8_t>(1u << (funct3 & 3));
      insn.imm = imm_s(raw);
      break;
    }
    case kOpImm: {
      insn.imm = imm_i(raw);
      switch (funct3) {
        case 0: set(insn, Op::ADDI, x, x, none); break;
        case 2: set(insn, Op::SLTI, x, x, none); break;
        case 3: set(insn, Op::SLTIU, x, x, none); break;
        case 4: set(insn, Op::XORI, x, x, none); break;
        case 6: set(insn, Op::ORI, x, x, none); break;
        case 7: set(insn, Op::ANDI, x, x, none); break;
        case 1:
          if (funct7 == 0) set(insn, Op::SLLI, x, x, none);
          insn.imm = insn.rs2;
          break;
        case 5:
          if (funct7 == 0) set(insn, Op::SRLI, x, x, none);
          else if (funct7 == 0x20) set(insn, Op::SRAI, x, x, none);
          insn.imm = insn.rs2;
          break;
      }
      break;
    }
    case kOpReg: {
      if (funct7 == 0) {
        static const Op ops[8] = {Op::ADD, Op::SLL, Op::SLT, Op::SLTU, Op::XOR, Op::SRL, Op::OR, Op::AND};
        set(insn, ops[funct3], x, x, x);
      } else if (funct7 == 0x20) {
        if (funct3 == 0) set(insn, Op::SUB, x, x, x);
        if (funct3 == 5) set(insn, Op::SRA, x, x, x);
      } else if (funct7 == 1) {
        static const Op ops[8] = {Op::MUL, Op::MULH, Op::MULHSU, Op::MULHU,
                                  Op::DIV, Op::DIVU, Op::REM, Op::REMU};
        set(insn, ops[funct3], x, x, x);
      }
      break;
    }
    case kOpMiscMem:
      if (funct3 == 0) set(insn, Op::FENCE, none, none, none);
      break;
    case kOpSystem:
      if (funct3 == 0) {
        if (raw == 0x00000073u) set(insn, Op::ECALL, none, none, none);
        else if (raw == 0x00100073u) set(insn, Op::EBREAK, none, none, none);
      } else if (funct3 != 4) {
        insn.csr = static_cast<uint16_t>(raw >> 20);
        if (insn.csr >= 1 && insn.csr <= 3) {
          static const Op ops[8] = {Op::ILLEGAL, Op::CSRRW, Op::CSRRS, Op::CSRRC,
                                    Op::ILLEGAL, Op::CSRRWI, Op::CSRRSI, Op::CSRRCI};
          set(insn, ops[funct3], x, funct3 < 4 ? x : none, none);
        }
      }
      break;
    case kOpAmo: {
      int amo = amo_from_funct5(raw >> 27);
      if (funct3 != 2 || amo < 0) break;
      insn.amo = static_cast<uint8_t>(amo);
      insn.aq = ((raw >> 26) & 1) != 0;
      insn.rl = ((raw >> 25) & 1) != 0;
      insn.size = 4;
      if (amo == AMO_LR) {
        if (insn.rs2 == 0) set(insn, Op::LR, x, x, none);
      } else if (amo == AMO_SC) {
        set(insn, Op::SC, x, x, x);
      } else {
        set(insn, Op::AMO, x, x, x);
      }
      break;
    }
    case kOpLoadFp:
      if (funct3 == 2) set(insn, Op::FLW, f, x, none);
      insn.size = 4;
      insn.imm = imm_i(raw);
      break;
    case kOpStoreFp:
      if (funct3 == 2) set(insn, Op::FSW, none, x, f);
      insn.size = 4;
      insn.imm = imm_s(raw);
      break;
    case kOpMadd:
    case kOpMsub:
    case kOpNmsub:
    case kOpNmadd: {
      if (((raw >> 25) & 3) != 0 || !valid_static_rm(insn.rm)) break;
      static const Op ops[4] = {Op::FMADD, Op::FMSUB, Op::FNMSUB, Op::FNMADD};
      set(insn, ops[(opcode >> 2) & 3], f, f, f, f);
      insn.uses_rm = true;
      break;
    }
    case kOpFp: {
      uint32_t rs2 = insn.rs2;
      bool rm_ok = valid_static_rm(insn.rm);
      switch (funct7) {
        case 0x00: if (rm_ok) set(insn, Op::FADD, f, f, f); insn.uses_rm = true; break;
        case 0x04: if (rm_ok) set(insn, Op::FSUB, f, f, f); insn.uses_rm = true; break;
        case 0x08: if (rm_ok) set(insn, Op::FMUL, f, f, f); insn.uses_rm = true; break;
        case 0x0C: if (rm_ok) set(insn, Op::FDIV, f, f, f); insn.uses_rm = true; break;
        case 0x2C: if (rm_ok && rs2 == 0) set(insn, Op::FSQRT, f, f, none); insn.uses_rm = true; break;
        case 0x10:
          if (funct3 == 0) set(insn, Op::FSGNJ, f, f, f);
          else if (funct3 == 1) set(insn, Op::FSGNJN, f, f, f);
          else if (funct3 == 2) set(insn, Op::FSGNJX, f, f, f);
          break;
        case 0x14:
          if (funct3 == 0) set(insn, Op::FMIN, f, f, f);
          else if (funct3 == 1) set(insn, Op::FMAX, f, f, f);
          break;
        case 0x60:
          if (rm_ok && rs2 == 0) set(insn, Op::FCVT_W_S, x, f, none);
          else if (rm_ok && rs2 == 1) set(insn, Op::FCVT_WU_S, x, f, none);
          insn.uses_rm = true;
          break;
        case 0x68:
          if (rm_ok && rs2 == 0) set(insn, Op::FCVT_S_W, f, x, none);
          else if (rm_ok && rs2 == 1) set(insn, Op::FCVT_S_WU, f, x, none);
          insn.uses_rm = true;
          break;
        case 0x70:
          if (rs2 == 0 && funct3 == 0) set(insn, Op::FMV_X_W, x, f, none);
          else if (rs2 == 0 && funct3 == 1) set(insn, Op::FCLASS, x, f, none);
          break;
        case 0x78:
          if (rs2 == 0 && funct3 == 0) set(insn, Op::FMV_W_X, f, x, none);
          break;
        case 0x50:
          if (funct3 == 2) set(insn, Op::FEQ, x, f, f);
          else if (funct3 == 1) set(insn, Op::FLT, x, f, f);
          else if (funct3 == 0) set(insn, Op::FLE, x, f, f);
          break;
        default:
          break;
      }
      if (insn.op == Op::ILLEGAL) insn.uses_rm = false;
      break;
    }
    case kOpCustom0:
      decode_custom0(insn);
      break;
    case kOpCustom3:
      decode_packed(insn);
      break;
    case kOpCustom1: {
      static const uint8_t sizes[8] = {1, 2, 4, 0, 1, 2, 0, 0};
      if (sizes[funct3] != 0) set(insn, Op::LDS, x, x, none);
      insn.size = sizes[funct3];
      insn.sign_ext = funct3 < 3;
      insn.imm = imm_i(raw);
      break;
    }
    case kOpCustom2:
      if (funct3 <= 2) {
        set(insn, Op::STS, none, x, x);
        insn.size = static_cast<uint8_t>(1u << funct3);
        insn.imm = imm_s(raw);
      } else if (funct3 == 3) {
        int amo = amo_from_funct5(raw >> 27);
        if (amo >= AMO_SWAP) {
          set(insn, Op::AMOS, x, x, x);
          insn.amo = static_cast<uint8_t>(amo);
          insn.size = 4;
        }
      }
      break;
    default:
      break;
  }
  if (insn.op == Op::ILLEGAL) {
    insn.rd_kind = insn.rs1_kind = insn.rs2_kind = insn.rs3_kind = RegKind::NONE;
  }
  return insn;
}

bool is_control(Op op) {
  switch (op) {
    case Op::JAL: case Op::JALR:
    case Op::BEQ: case Op::BNE: case Op::BLT: case Op::BGE: case Op::BLTU: case Op::BGEU:
    case Op::CB_ADD: case Op::CB_WAIT: case Op::YIELD: case Op::EXIT: case Op::BAR_SYNC:
      return true;
    default:
      return false;
  }
}

// The integer pipe of the requirements: integer and M arithmetic, branch compare, warp operations
// and ID reads. Control instructions pass through it to reach convergence.
bool runs_on_alu(Op op) {
  if (is_control(op)) return true;
  switch (op) {
    case Op::LUI: case Op::AUIPC:
    case Op::ADDI: case Op::SLTI: case Op::SLTIU: case Op::XORI: case Op::ORI: case Op::ANDI:
    case Op::SLLI: case Op::SRLI: case Op::SRAI:
    case Op::ADD: case Op::SUB: case Op::SLL: case Op::SLT: case Op::SLTU: case Op::XOR:
    case Op::SRL: case Op::SRA: case Op::OR: case Op::AND:
    case Op::MUL: case Op::MULH: case Op::MULHSU: case Op::MULHU:
    case Op::DIV: case Op::DIVU: case Op::REM: case Op::REMU:
    case Op::SCT_ID: case Op::VOTE_ALL: case Op::VOTE_ANY: case Op::VOTE_UNI: case Op::BALLOT:
    case Op::SHFL_IDX: case Op::SHFL_UP: case Op::SHFL_DOWN: case Op::SHFL_XOR:
    case Op::CSRRW: case Op::CSRRS: case Op::CSRRC: case Op::CSRRWI: case Op::CSRRSI: case Op::CSRRCI:
      return true;
    default:
      return false;
  }
}

std::string disassemble(const Insn& insn) {
  static const char* names[] = {
      "illegal", "lui", "auipc", "jal", "jalr", "beq", "bne", "blt", "bge", "bltu", "bgeu",
      "lb", "lh", "lw", "lbu", "lhu", "sb", "sh", "sw", "addi", "slti", "sltiu", "xori", "ori",
      "andi", "slli", "srli", "srai", "add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra",
      "or", "and", "fence", "ecall", "ebreak", "mul", "mulh", "mulhsu", "mulhu", "div", "divu",
      "rem", "remu", "lr.w", "sc.w", "amo", "csrrw", "csrrs", "csrrc", "csrrwi", "csrrsi",
      "csrrci", "flw", "fsw", "fmadd.s", "fmsub.s", "fnmsub.s", "fnmadd.s", "fadd.s", "fsub.s",
      "fmul.s", "fdiv.s", "fsqrt.s", "fsgnj.s", "fsgnjn.s", "fsgnjx.s", "fmin.s", "fmax.s",
      "fcvt.w.s", "fcvt.wu.s", "fmv.x.w", "feq.s", "flt.s", "fle.s", "fclass.s", "fcvt.s.w",
      "fcvt.s.wu", "fmv.w.x", "sct.id", "cb.add", "cb.wait", "yield", "exit", "bar.sync",
      "vote.all", "vote.any", "vote.uni", "ballot", "shfl.idx", "shfl.up", "shfl.down",
      "shfl.xor", "sfu", "lds", "sts", "amos", "packed", "fmma"};
  static const char* packed_names[] = {"fadd", "fsub", "fmul", "fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax",
                                       "fcvt.p.s", "fcvt.s.p", "fle", "flt", "feq", "fmadd", "fmsub",
                                       "fnmsub", "fnmadd"};
  char text[96];
  auto reg = [](RegKind kind, int num) {
    return std::string(kind == RegKind::F ? "f" : "x") + std::to_string(num);
  };
  std::string out = names[static_cast<int>(insn.op)];
  if (insn.op == Op::PACKED)
    out = std::string(packed_names[static_cast<int>(insn.packed)]) + (insn.bf16 ? ".bf2" : ".h2");
  if (insn.op == Op::MMA)
    out = std::string(insn.upper_half ? "fmma.hi" : "fmma.lo") + (insn.bf16 ? ".bf2" : ".h2");
  std::string operands;
  if (insn.rd_kind != RegKind::NONE) operands += reg(insn.rd_kind, insn.rd);
  if (insn.rs1_kind != RegKind::NONE) operands += (operands.empty() ? "" : ",") + reg(insn.rs1_kind, insn.rs1);
  if (insn.rs2_kind != RegKind::NONE) operands += (operands.empty() ? "" : ",") + reg(insn.rs2_kind, insn.rs2);
  if (insn.rs3_kind != RegKind::NONE) operands += (operands.empty() ? "" : ",") + reg(insn.rs3_kind, insn.rs3);
  std::snprintf(text, sizeof(text), "%s %s imm=%d (%08x)", out.c_str(), operands.c_str(), insn.imm, insn.raw);
  return text;
}

}  // namespace sct
