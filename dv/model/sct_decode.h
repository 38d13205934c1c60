#pragma once

#include <cstdint>
#include <string>

#include "sct_fp.h"

namespace sct {

enum class Op : uint8_t {
  ILLEGAL,
  // RV32I
  LUI, AUIPC, JAL, JALR,
  BEQ, BNE, BLT, BGE, BLTU, BGEU,
  LB, LH, LW, LBU, LHU, SB, SH, SW,
  ADDI, SLTI, SLTIU, XORI, ORI, ANDI, SLLI, SRLI, SRAI,
  ADD, SUB, SLL, SLT, SLTU, XOR, SRL, SRA, OR, AND,
  FENCE, ECALL, EBREAK,
  // M
  MUL, MULH, MULHSU, MULHU, DIV, DIVU, REM, REMU,
  // A
  LR, SC, AMO,
  // Zicsr
  CSRRW, CSRRS, CSRRC, CSRRWI, CSRRSI, CSRRCI,
  // F
  FLW, FSW, FMADD, FMSUB, FNMSUB, FNMADD, FADD, FSUB, FMUL, FDIV, FSQRT,
  FSGNJ, FSGNJN, FSGNJX, FMIN, FMAX, FCVT_W_S, FCVT_WU_S, FMV_X_W, FEQ, FLT, FLE, FCLASS,
  FCVT_S_W, FCVT_S_WU, FMV_W_X,
  // SIMT extension
  SCT_ID, CB_ADD, CB_WAIT, YIELD, EXIT, BAR_SYNC,
  VOTE_ALL, VOTE_ANY, VOTE_UNI, BALLOT,
  SHFL_IDX, SHFL_UP, SHFL_DOWN, SHFL_XOR,
  SFU, LDS, STS, AMOS,
  // packed FP16 and BF16
  PACKED,
  // matrix multiply-accumulate
  MMA,
};

// Atomic operation codes of the atomic port
enum AmoCode : uint8_t {
  AMO_LR = 0, AMO_SC = 1, AMO_SWAP = 2, AMO_ADD = 3, AMO_XOR = 4, AMO_AND = 5, AMO_OR = 6,
  AMO_MIN = 7, AMO_MAX = 8, AMO_MINU = 9, AMO_MAXU = 10
};

enum SfuFunc : uint8_t { SFU_RCP = 0, SFU_RSQRT = 1, SFU_EXP2 = 2, SFU_LOG2 = 3, SFU_SIN = 4, SFU_COS = 5 };

enum class RegKind : uint8_t { NONE, X, F };

struct Insn {
  uint32_t raw = 0;
  Op op = Op::ILLEGAL;
  uint8_t rd = 0, rs1 = 0, rs2 = 0, rs3 = 0;
  RegKind rd_kind = RegKind::NONE, rs1_kind = RegKind::NONE, rs2_kind = RegKind::NONE,
          rs3_kind = RegKind::NONE;
  int32_t imm = 0;
  uint8_t rm = 0;       // rounding mode field, 7 is dynamic
  bool uses_rm = false;
  uint8_t size = 4;     // memory access bytes
  bool sign_ext = false;
  uint8_t amo = 0;      // AmoCode
  bool aq = false;
  bool rl = false;
  uint16_t csr = 0;
  uint8_t sfu = 0;      // SfuFunc
  PackedOp packed = PackedOp::FADD;
  bool bf16 = false;    // format bit of a packed or matrix instruction
  bool upper_half = false;  // rows 4-7 of A for a matrix instruction
};

Insn decode(uint32_t raw);

// True for instructions after which the warp's group is decided again.
bool is_control(Op op);

// True for instructions that the integer pipe executes in two beats (ALU_BUSY counts them).
bool runs_on_alu(Op op);

std::string disassemble(const Insn& insn);

}  // namespace sct
