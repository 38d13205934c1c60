#include "sct_mma.h"

#include <algorithm>

namespace sct {

namespace {

constexpr int kGridBits = 27;  // addends are cut to multiples of 2^(E - 27)

enum class Kind : uint8_t { ZERO, FINITE, INF, NAN_QUIET, NAN_SIGNALING };

// value = sig * 2^(exp - frac_bits) for a finite operand
struct Operand {
  Kind kind;
  bool sign;
  uint32_t sig;
  int exp;
};

Operand unpack(uint32_t bits, int width, int frac_bits, int min_exp) {
  const int exp_bits = width - 1 - frac_bits;
  const uint32_t all_ones = (1u << exp_bits) - 1;
  const int bias = static_cast<int>(all_ones >> 1);
  Operand op{Kind::ZERO, ((bits >> (width - 1)) & 1) != 0, 0, 0};
  uint32_t field = (bits >> frac_bits) & all_ones;
  uint32_t frac = bits & ((1u << frac_bits) - 1);
  if (field == all_ones) {
    if (frac == 0) op.kind = Kind::INF;
    else op.kind = ((frac >> (frac_bits - 1)) & 1) ? Kind::NAN_QUIET : Kind::NAN_SIGNALING;
  } else if (field == 0) {
    if (frac != 0) op = Operand{Kind::FINITE, op.sign, frac, min_exp};
  } else {
    op = Operand{Kind::FINITE, op.sign, frac | (1u << frac_bits), static_cast<int>(field) - bias};
  }
  return op;
}

bool is_nan(const Operand& op) { return op.kind == Kind::NAN_QUIET || op.kind == Kind::NAN_SIGNALING; }

int bit_length(uint64_t x) { return x == 0 ? 0 : 64 - __builtin_clzll(x); }

// Keep magnitude >> shift, rounded by the mode; inexact reports a nonzero remainder.
uint64_t round_shift(uint64_t magnitude, int shift, bool negative, int rm, bool& inexact) {
  if (shift <= 0) {
    inexact = false;
    return magnitude << -shift;
  }
  uint64_t kept = shift >= 64 ? 0 : magnitude >> shift;
  uint64_t rest = shift >= 64 ? magnitude : magnitude & ((1ull << shift) - 1);
  inexact = rest != 0;
  // Compare the remainder with half a unit without forming 2^(shift-1) when it is too wide.
  int above_half = 0;  // -1 below, 0 at, +1 above
  if (shift > 63) {
    above_half = -1;
  } else {
    uint64_t half = 1ull << (shift - 1);
    above_half = rest > half ? 1 : (rest == half ? 0 : -1);
  }
  bool up = false;
  switch (rm) {
    case RM_RNE: up = above_half > 0 || (above_half == 0 && (kept & 1)); break;
    case RM_RTZ: up = false; break;
    case RM_RDN: up = negative && inexact; break;
    case RM_RUP: up = !negative && inexact; break;
    default: up = above_half >= 0; break;
  }
  return kept + (up ? 1 : 0);
}

uint32_t overflowed(bool negative, int rm) {
  bool largest = rm == RM_RTZ || (rm == RM_RDN && !negative) || (rm == RM_RUP && negative);
  return (negative ? 0x80000000u : 0) | (largest ? 0x7F7FFFFFu : 0x7F800000u);
}

// Round (-1)^negative * magnitude * 2^scale to binary32 once.
FpResult round_sum(bool negative, uint64_t magnitude, int scale, int rm, bool dropped) {
  const int top = scale + bit_length(magnitude) - 1;

  // Tininess after rounding to 24 bits with an unbounded exponent
  bool unused;
  uint64_t unbounded = round_shift(magnitude, top - 23 - scale, negative, rm, unused);
  bool tiny = top - 23 + bit_length(unbounded) - 1 < -126;

  int quantum = std::max(top - 23, -149);
  bool inexact;
  uint64_t count = round_shift(magnitude, quantum - scale, negative, rm, inexact);
  if (count == (1ull << 24)) {
    count >>= 1;
    quantum++;
  }
  uint8_t flags = (inexact || dropped) ? FF_NX : 0;
  if (tiny && (flags & FF_NX)) flags |= FF_UF;
  uint32_t sign = negative ? 0x80000000u : 0;
  if (count < (1ull << 23)) return FpResult{sign | static_cast<uint32_t>(count), flags};
  int biased = quantum + 150;
  if (biased >= 255) return FpResult{overflowed(negative, rm), static_cast<uint8_t>(FF_OF | FF_NX)};
  return FpResult{sign | (static_cast<uint32_t>(biased) << 23) | (static_cast<uint32_t>(count) & 0x7FFFFF), flags};
}

}  // namespace

FpResult mma_dot(const FpFormat& format, const std::array<uint16_t, kMmaTile>& a,
                 const std::array<uint16_t, kMmaTile>& b, uint32_t c, int rm) {
  const int frac_bits = format.precision - 1;
  std::array<Operand, kMmaTile> x{};
  std::array<Operand, kMmaTile> y{};
  for (int k = 0; k < kMmaTile; k++) {
    x[k] = unpack(a[k], 16, frac_bits, format.min_exp);
    y[k] = unpack(b[k], 16, frac_bits, format.min_exp);
  }
  const Operand z = unpack(c, 32, 23, -126);

  // SPECIAL CASES
  bool invalid = z.kind == Kind::NAN_SIGNALING;
  bool nan = is_nan(z);
  bool positive_inf = z.kind == Kind::INF && !z.sign;
  bool negative_inf = z.kind == Kind::INF && z.sign;
  for (int k = 0; k < kMmaTile; k++) {
    if (x[k].kind == Kind::NAN_SIGNALING || y[k].kind == Kind::NAN_SIGNALING) invalid = true;
    if (is_nan(x[k]) || is_nan(y[k])) {
      nan = true;
      continue;
    }
    bool inf = x[k].kind == Kind::INF || y[k].kind == Kind::INF;
    bool zero = x[k].kind == Kind::ZERO || y[k].kind == Kind::ZERO;
    if (inf && zero) {
      invalid = true;
      nan = true;
    } else if (inf) {
      if (x[k].sign != y[k].sign) negative_inf = true;
      else positive_inf = true;
    }
  }
  if (positive_inf && negative_inf) {
    invalid = true;
    nan = true;
  }
  if (nan) return FpResult{kCanonicalNan, static_cast<uint8_t>(invalid ? FF_NV : 0)};
  if (positive_inf) return FpResult{0x7F800000u, 0};
  if (negative_inf) return FpResult{0xFF800000u, 0};

  // ADDENDS
  struct Addend {
    bool sign;
    uint64_t sig;
    int lsb;    // exponent of the last significand bit
    int align;  // alignment exponent
  };
  std::array<Addend, kMmaTile + 1> addends{};
  int count = 0;
  int zeros = 0;
  int negative_zeros = 0;
  for (int k = 0; k < kMmaTile; k++) {
    bool sign = x[k].sign != y[k].sign;
    if (x[k].kind == Kind::ZERO || y[k].kind == Kind::ZERO) {
      zeros++;
      negative_zeros += sign ? 1 : 0;
      continue;
    }
    addends[count++] = Addend{sign, static_cast<uint64_t>(x[k].sig) * y[k].sig,
                              x[k].exp + y[k].exp - 2 * frac_bits, x[k].exp + y[k].exp + 1};
  }
  if (z.kind == Kind::ZERO) {
    zeros++;
    negative_zeros += z.sign ? 1 : 0;
  } else {
    addends[count++] = Addend{z.sign, z.sig, z.exp - 23, z.exp};
  }
  if (count == 0) {
    bool negative = negative_zeros == zeros || (rm == RM_RDN && negative_zeros > 0);
    return FpResult{negative ? 0x80000000u : 0, 0};
  }

  // TRUNCATE AND SUM
  int top = addends[0].align;
  for (int i = 1; i < count; i++) top = std::max(top, addends[i].align);
  const int grid = top - kGridBits;
  int64_t total = 0;
  bool dropped = false;
  for (int i = 0; i < count; i++) {
    const Addend& t = addends[i];
    uint64_t part;
    int shift = grid - t.lsb;
    if (shift <= 0) {
      part = t.sig << -shift;
    } else if (shift >= 64) {
      part = 0;
      dropped = true;
    } else {
      part = t.sig >> shift;
      if (t.sig & ((1ull << shift) - 1)) dropped = true;
    }
    total += t.sign ? -static_cast<int64_t>(part) : static_cast<int64_t>(part);
  }
  if (total == 0) return FpResult{rm == RM_RDN ? 0x80000000u : 0, static_cast<uint8_t>(dropped ? FF_NX : 0)};
  bool negative = total < 0;
  uint64_t magnitude = negative ? static_cast<uint64_t>(-total) : static_cast<uint64_t>(total);
  return round_sum(negative, magnitude, grid, rm, dropped);
}

void mma_tile(const FpFormat& format, bool upper_half, int rm, const std::array<uint32_t, 32>& a,
              const std::array<uint32_t, 32>& b, const std::array<uint32_t, 32>& c,
              std::array<uint32_t, 32>& d, uint8_t& flags) {
  flags = 0;
  for (int t = 0; t < 32; t++) {
    const int row = (upper_half ? 4 : 0) + t / 8;
    const int column = t % 8;
    std::array<uint16_t, kMmaTile> a_row{};
    std::array<uint16_t, kMmaTile> b_column{};
    for (int k = 0; k < kMmaTile; k++) {
      a_row[k] = static_cast<uint16_t>(a[4 * row + k / 2] >> (16 * (k % 2)));
      b_column[k] = static_cast<uint16_t>(b[4 * column + k / 2] >> (16 * (k % 2)));
    }
    FpResult r = mma_dot(format, a_row, b_column, c[t], rm);
    d[t] = r.value;
    flags |= r.flags;
  }
}

}  // namespace sct
