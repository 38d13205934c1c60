#pragma once

#include <cstdint>

namespace sct {

// RISC-V rounding modes
enum FpRound : uint8_t { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4 };

// RISC-V fflags bits
enum FpFlag : uint8_t { FF_NX = 1, FF_UF = 2, FF_OF = 4, FF_DZ = 8, FF_NV = 16 };

struct FpResult {
  uint32_t value;
  uint8_t flags;
};

constexpr uint32_t kCanonicalNan = 0x7FC00000u;

FpResult fp_add(uint32_t a, uint32_t b, int rm);
FpResult fp_sub(uint32_t a, uint32_t b, int rm);
FpResult fp_mul(uint32_t a, uint32_t b, int rm);
// a * b + c, rounded once; negate_product and negate_addend give the four RISC-V forms
FpResult fp_fma(uint32_t a, uint32_t b, uint32_t c, bool negate_product, bool negate_addend, int rm);
FpResult fp_div(uint32_t a, uint32_t b, int rm);
FpResult fp_sqrt(uint32_t a, int rm);

FpResult fp_to_i32(uint32_t a, int rm);
FpResult fp_to_u32(uint32_t a, int rm);
FpResult fp_from_i32(uint32_t a, int rm);
FpResult fp_from_u32(uint32_t a, int rm);

FpResult fp_eq(uint32_t a, uint32_t b);
FpResult fp_lt(uint32_t a, uint32_t b);
FpResult fp_le(uint32_t a, uint32_t b);
FpResult fp_min(uint32_t a, uint32_t b);
FpResult fp_max(uint32_t a, uint32_t b);
uint32_t fp_class(uint32_t a);

bool fp_is_nan(uint32_t a);
bool fp_is_snan(uint32_t a);

// PACKED FP16 AND BF16
// A format is given by its precision (with the hidden bit) and its exponent range.
struct FpFormat {
  int precision;
  int min_exp;
  int max_exp;
};

constexpr FpFormat kFp16{11, -14, 15};
constexpr FpFormat kBf16{8, -126, 127};

enum class PackedOp : uint8_t {
  FADD, FSUB, FMUL, FSGNJ, FSGNJN, FSGNJX, FMIN, FMAX, NARROW, WIDEN, FLE, FLT, FEQ,
  FMADD, FMSUB, FNMSUB, FNMADD
};

// Round sign * sig * 2^exp once into the format, tininess after rounding.
FpResult fp_round_format(const FpFormat& format, bool sign, int exp, uint64_t sig, int rm);

// One lane: rd is the old destination, the addend of the fused forms; select is the element
// that WIDEN takes.
FpResult fp_packed(PackedOp op, const FpFormat& format, int rm, uint32_t rs1, uint32_t rs2, uint32_t rd,
                   int select);

}  // namespace sct
