#include <cstdio>
#include <cstring>

#include "sct_fp.h"
#include "sct_mma.h"

using namespace sct;

namespace {

// Packed operations are named h2.OP or bf2.OP; widen takes its element from c.
bool packed(const char* name, unsigned rm, unsigned a, unsigned b, unsigned c, FpResult& r) {
  static const char* const ops[] = {"fadd", "fsub", "fmul", "fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax", "narrow",
                                    "widen", "fle", "flt", "feq", "fmadd", "fmsub", "fnmsub", "fnmadd"};
  const FpFormat* format = nullptr;
  if (!std::strncmp(name, "h2.", 3)) format = &kFp16;
  else if (!std::strncmp(name, "bf2.", 4)) format = &kBf16;
  else return false;
  const char* op = std::strchr(name, '.') + 1;
  for (unsigned index = 0; index < sizeof(ops) / sizeof(ops[0]); index++) {
    if (std::strcmp(op, ops[index])) continue;
    r = fp_packed(static_cast<PackedOp>(index), *format, static_cast<int>(rm), a, b, c, static_cast<int>(c & 1));
    return true;
  }
  return false;
}

// A matrix dot product: four words of A (two elements each), four of B and C.
FpResult mma(const char* name, unsigned rm) {
  const FpFormat& format = std::strcmp(name, "mma.bf2") ? kFp16 : kBf16;
  std::array<uint16_t, kMmaTile> a{};
  std::array<uint16_t, kMmaTile> b{};
  unsigned word;
  for (int k = 0; k < kMmaTile; k += 2) {
    if (std::scanf("%x", &word) != 1) return FpResult{0, 0xFF};
    a[k] = static_cast<uint16_t>(word);
    a[k + 1] = static_cast<uint16_t>(word >> 16);
  }
  for (int k = 0; k < kMmaTile; k += 2) {
    if (std::scanf("%x", &word) != 1) return FpResult{0, 0xFF};
    b[k] = static_cast<uint16_t>(word);
    b[k + 1] = static_cast<uint16_t>(word >> 16);
  }
  if (std::scanf("%x", &word) != 1) return FpResult{0, 0xFF};
  return mma_dot(format, a, b, word, static_cast<int>(rm));
}

}  // namespace

int main() {
  char op[24];
  unsigned rm;
  unsigned a;
  unsigned b;
  unsigned c;
  while (std::scanf("%23s %x", op, &rm) == 2) {
    FpResult r{0, 0};
    if (!std::strncmp(op, "mma.", 4)) {
      r = mma(op, rm);
      std::printf("%08x %02x\n", r.value, r.flags);
      continue;
    }
    if (std::scanf("%x %x %x", &a, &b, &c) != 3) return 2;
    if (!std::strcmp(op, "add")) r = fp_add(a, b, rm);
    else if (!std::strcmp(op, "sub")) r = fp_sub(a, b, rm);
    else if (!std::strcmp(op, "mul")) r = fp_mul(a, b, rm);
    else if (!std::strcmp(op, "div")) r = fp_div(a, b, rm);
    else if (!std::strcmp(op, "sqrt")) r = fp_sqrt(a, rm);
    else if (!std::strcmp(op, "fmadd")) r = fp_fma(a, b, c, false, false, rm);
    else if (!std::strcmp(op, "fmsub")) r = fp_fma(a, b, c, false, true, rm);
    else if (!std::strcmp(op, "fnmsub")) r = fp_fma(a, b, c, true, false, rm);
    else if (!std::strcmp(op, "fnmadd")) r = fp_fma(a, b, c, true, true, rm);
    else if (!std::strcmp(op, "f2i")) r = fp_to_i32(a, rm);
    else if (!std::strcmp(op, "f2u")) r = fp_to_u32(a, rm);
    else if (!std::strcmp(op, "i2f")) r = fp_from_i32(a, rm);
    else if (!std::strcmp(op, "u2f")) r = fp_from_u32(a, rm);
    else if (!std::strcmp(op, "eq")) r = fp_eq(a, b);
    else if (!std::strcmp(op, "lt")) r = fp_lt(a, b);
    else if (!std::strcmp(op, "le")) r = fp_le(a, b);
    else if (!std::strcmp(op, "min")) r = fp_min(a, b);
    else if (!std::strcmp(op, "max")) r = fp_max(a, b);
    else if (!std::strcmp(op, "class")) r = FpResult{fp_class(a), 0};
    else if (packed(op, rm, a, b, c, r)) {
    } else {
      std::fprintf(stderr, "unknown op %s\n", op);
      return 2;
    }
    std::printf("%08x %02x\n", r.value, r.flags);
  }
  return 0;
}
