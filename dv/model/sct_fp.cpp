#include "sct_fp.h"

namespace sct {

namespace {

using u128 = unsigned __int128;

constexpr int kBias = 127;
constexpr int kMinExp = -149;  // exponent of the smallest subnormal
constexpr int kNormBit = 100;  // working position of the leading one when adding

// UNPACKING
struct Unpacked {
  bool sign;
  int field;       // biased exponent field
  uint32_t frac;   // fraction field
  bool nan;
  bool inf;
  bool zero;
  uint32_t sig;    // significand with hidden bit, finite non-zero only
  int exp;         // value = sig * 2^exp
};

Unpacked unpack(uint32_t bits) {
  Unpacked u{};
  u.sign = (bits >> 31) != 0;
  u.field = static_cast<int>((bits >> 23) & 0xFF);
  u.frac = bits & 0x7FFFFF;
  u.nan = u.field == 0xFF && u.frac != 0;
  u.inf = u.field == 0xFF && u.frac == 0;
  u.zero = u.field == 0 && u.frac == 0;
  if (u.field == 0) {
    u.sig = u.frac;
    u.exp = kMinExp;
  } else {
    u.sig = u.frac | 0x800000u;
    u.exp = u.field - kBias - 23;
  }
  return u;
}

int msb(u128 value) {
  int position = -1;
  while (value != 0) {
    value >>= 1;
    position++;
  }
  return position;
}

uint32_t signed_zero(bool sign) { return sign ? 0x80000000u : 0u; }
uint32_t signed_inf(bool sign) { return sign ? 0xFF800000u : 0x7F800000u; }

bool round_up(bool sign, bool odd, bool round_bit, bool sticky, int rm) {
  switch (rm) {
    case RM_RNE: return round_bit && (sticky || odd);
    case RM_RTZ: return false;
    case RM_RDN: return sign && (round_bit || sticky);
    case RM_RUP: return !sign && (round_bit || sticky);
    case RM_RMM: return round_bit;
    default: return false;
  }
}

// Drop `shift` low bits of sig and report the round and sticky bits.
u128 drop_bits(u128 sig, int shift, bool& round_bit, bool& sticky) {
  round_bit = false;
  sticky = false;
  if (shift <= 0) return sig << (-shift);
  if (shift > 128) {
    sticky = sig != 0;
    return 0;
  }
  u128 below = (shift == 128) ? sig : (sig & ((static_cast<u128>(1) << shift) - 1));
  u128 half = static_cast<u128>(1) << (shift - 1);
  round_bit = (below & half) != 0;
  sticky = (below & (half - 1)) != 0;
  return (shift == 128) ? 0 : (sig >> shift);
}

// ROUNDING
// Round sign * sig * 2^exp to binary32. sig may carry a jammed sticky bit in its lsb as long as
// it lies at least two places below the rounding position. Tininess is detected after rounding.
FpResult round_pack(bool sign, int exp, u128 sig, int rm) {
  FpResult result{signed_zero(sign), 0};
  if (sig == 0) return result;

  int lead = msb(sig) + exp;
  int lsb_exp = lead - 23;
  if (lsb_exp < kMinExp) lsb_exp = kMinExp;

  bool round_bit;
  bool sticky;
  u128 kept = drop_bits(sig, lsb_exp - exp, round_bit, sticky);
  bool inexact = round_bit || sticky;
  if (round_up(sign, (kept & 1) != 0, round_bit, sticky, rm)) kept++;
  if (kept == (static_cast<u128>(1) << 24)) {
    kept >>= 1;
    lsb_exp++;
  }

  // tininess with an unbounded exponent
  bool tiny = false;
  if (lead < -126) {
    bool tiny_round;
    bool tiny_sticky;
    u128 unbounded = drop_bits(sig, lead - 23 - exp, tiny_round, tiny_sticky);
    if (round_up(sign, (unbounded & 1) != 0, tiny_round, tiny_sticky, rm)) unbounded++;
    int unbounded_lead = lead + ((unbounded >> 24) != 0 ? 1 : 0);
    tiny = unbounded_lead < -126;
  }

  if (kept >= (static_cast<u128>(1) << 23)) {
    int field = lsb_exp + 23 + kBias;
    if (field >= 0xFF) {
      result.flags = FF_OF | FF_NX;
      bool to_inf = rm == RM_RNE || rm == RM_RMM || (rm == RM_RDN && sign) || (rm == RM_RUP && !sign);
      result.value = to_inf ? signed_inf(sign) : (signed_zero(sign) | 0x7F7FFFFFu);
      return result;
    }
    result.value = signed_zero(sign) | (static_cast<uint32_t>(field) << 23) |
                   (static_cast<uint32_t>(kept) & 0x7FFFFF);
  } else {
    result.value = signed_zero(sign) | static_cast<uint32_t>(kept);
  }
  if (inexact) result.flags |= FF_NX;
  if (tiny && inexact) result.flags |= FF_UF;
  return result;
}

// EXACT SUMS
struct Term {
  bool sign;
  int exp;
  u128 sig;
};

Term normalize(Term term) {
  int shift = kNormBit - msb(term.sig);
  term.sig <<= shift;
  term.exp -= shift;
  return term;
}

u128 shift_right_jam(u128 sig, int shift) {
  if (shift <= 0) return sig;
  if (shift >= 127) return sig != 0 ? 1 : 0;
  u128 out = sig >> shift;
  if ((sig & ((static_cast<u128>(1) << shift) - 1)) != 0) out |= 1;
  return out;
}

// Sum of two non-zero terms; a zero sig in the result means exact cancellation.
Term add_terms(Term x, Term y) {
  x = normalize(x);
  y = normalize(y);
  if (x.exp < y.exp) {
    Term swap = x;
    x = y;
    y = swap;
  }
  y.sig = shift_right_jam(y.sig, x.exp - y.exp);
  Term sum{x.sign, x.exp, 0};
  if (x.sign == y.sign) {
    sum.sig = x.sig + y.sig;
  } else if (x.sig >= y.sig) {
    sum.sig = x.sig - y.sig;
  } else {
    sum.sig = y.sig - x.sig;
    sum.sign = y.sign;
  }
  return sum;
}

FpResult nan_result(bool invalid) { return FpResult{kCanonicalNan, static_cast<uint8_t>(invalid ? FF_NV : 0)}; }

FpResult add_signed(uint32_t a_bits, uint32_t b_bits, bool negate_b, int rm) {
  Unpacked a = unpack(a_bits);
  Unpacked b = unpack(b_bits);
  if (negate_b) b.sign = !b.sign;
  if (a.nan || b.nan) return nan_result(fp_is_snan(a_bits) || fp_is_snan(b_bits));
  if (a.inf && b.inf) {
    if (a.sign != b.sign) return nan_result(true);
    return FpResult{signed_inf(a.sign), 0};
  }
  if (a.inf) return FpResult{signed_inf(a.sign), 0};
  if (b.inf) return FpResult{signed_inf(b.sign), 0};
  if (a.zero && b.zero) {
    bool sign = (a.sign == b.sign) ? a.sign : (rm == RM_RDN);
    return FpResult{signed_zero(sign), 0};
  }
  if (a.zero) return FpResult{signed_zero(b.sign) | (b_bits & 0x7FFFFFFFu), 0};
  if (b.zero) return FpResult{a_bits, 0};
  Term sum = add_terms(Term{a.sign, a.exp, a.sig}, Term{b.sign, b.exp, b.sig});
  if (sum.sig == 0) return FpResult{signed_zero(rm == RM_RDN), 0};
  return round_pack(sum.sign, sum.exp, sum.sig, rm);
}

u128 isqrt(u128 value, bool& exact) {
  u128 root = 0;
  u128 bit = static_cast<u128>(1) << 126;
  while (bit > value) bit >>= 2;
  while (bit != 0) {
    if (value >= root + bit) {
      value -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  exact = value == 0;
  return root;
}

}  // namespace

bool fp_is_nan(uint32_t a) { return ((a >> 23) & 0xFF) == 0xFF && (a & 0x7FFFFF) != 0; }
bool fp_is_snan(uint32_t a) { return fp_is_nan(a) && (a & 0x400000) == 0; }

FpResult fp_add(uint32_t a, uint32_t b, int rm) { return add_signed(a, b, false, rm); }
FpResult fp_sub(uint32_t a, uint32_t b, int rm) { return add_signed(a, b, true, rm); }

FpResult fp_mul(uint32_t a_bits, uint32_t b_bits, int rm) {
  Unpacked a = unpack(a_bits);
  Unpacked b = unpack(b_bits);
  bool sign = a.sign != b.sign;
  if (a.nan || b.nan) return nan_result(fp_is_snan(a_bits) || fp_is_snan(b_bits));
  if ((a.inf && b.zero) || (a.zero && b.inf)) return nan_result(true);
  if (a.inf || b.inf) return FpResult{signed_inf(sign), 0};
  if (a.zero || b.zero) return FpResult{signed_zero(sign), 0};
  return round_pack(sign, a.exp + b.exp, static_cast<u128>(a.sig) * b.sig, rm);
}

FpResult fp_fma(uint32_t a_bits, uint32_t b_bits, uint32_t c_bits, bool negate_product,
                bool negate_addend, int rm) {
  Unpacked a = unpack(a_bits);
  Unpacked b = unpack(b_bits);
  Unpacked c = unpack(c_bits);
  bool any_snan = fp_is_snan(a_bits) || fp_is_snan(b_bits) || fp_is_snan(c_bits);
  bool product_sign = (a.sign != b.sign) != negate_product;
  bool addend_sign = c.sign != negate_addend;

  // Infinity times zero is invalid even when the addend is a quiet NaN.
  if ((a.inf && b.zero) || (a.zero && b.inf)) return nan_result(true);
  if (a.nan || b.nan || c.nan) return nan_result(any_snan);
  if (a.inf || b.inf) {
    if (c.inf && addend_sign != product_sign) return nan_result(true);
    return FpResult{signed_inf(product_sign), 0};
  }
  if (c.inf) return FpResult{signed_inf(addend_sign), 0};
  if (a.zero || b.zero) {
    if (c.zero) {
      bool sign = (product_sign == addend_sign) ? product_sign : (rm == RM_RDN);
      return FpResult{signed_zero(sign), 0};
    }
    return FpResult{signed_zero(addend_sign) | (c_bits & 0x7FFFFFFFu), 0};
  }
  Term product{product_sign, a.exp + b.exp, static_cast<u128>(a.sig) * b.sig};
  if (c.zero) return round_pack(product.sign, product.exp, product.sig, rm);
  Term sum = add_terms(product, Term{addend_sign, c.exp, c.sig});
  if (sum.sig == 0) return FpResult{signed_zero(rm == RM_RDN), 0};
  return round_pack(sum.sign, sum.exp, sum.sig, rm);
}

FpResult fp_div(uint32_t a_bits, uint32_t b_bits, int rm) {
  Unpacked a = unpack(a_bits);
  Unpacked b = unpack(b_bits);
  bool sign = a.sign != b.sign;
  if (a.nan || b.nan) return nan_result(fp_is_snan(a_bits) || fp_is_snan(b_bits));
  if (a.inf && b.inf) return nan_result(true);
  if (a.zero && b.zero) return nan_result(true);
  if (a.inf) return FpResult{signed_inf(sign), 0};
  if (b.inf) return FpResult{signed_zero(sign), 0};
  if (b.zero) return FpResult{signed_inf(sign), FF_DZ};
  if (a.zero) return FpResult{signed_zero(sign), 0};
  Term x = Term{a.sign, a.exp, a.sig};
  Term y = Term{b.sign, b.exp, b.sig};
  int x_shift = 23 - msb(x.sig);
  int y_shift = 23 - msb(y.sig);
  u128 numerator = static_cast<u128>(x.sig) << (x_shift + 40);
  u128 denominator = static_cast<u128>(y.sig) << y_shift;
  u128 quotient = numerator / denominator;
  if (numerator % denominator != 0) quotient |= 1;
  int exp = (x.exp - x_shift) - (y.exp - y_shift) - 40;
  return round_pack(sign, exp, quotient, rm);
}

FpResult fp_sqrt(uint32_t a_bits, int rm) {
  Unpacked a = unpack(a_bits);
  if (a.nan) return nan_result(fp_is_snan(a_bits));
  if (a.zero) return FpResult{a_bits, 0};
  if (a.sign) return nan_result(true);
  if (a.inf) return FpResult{a_bits, 0};
  u128 sig = a.sig;
  int exp = a.exp;
  if ((exp & 1) != 0) {
    sig <<= 1;
    exp -= 1;
  }
  bool exact;
  u128 root = isqrt(sig << 80, exact);
  if (!exact) root |= 1;
  return round_pack(false, (exp - 80) / 2, root, rm);
}

// CONVERSIONS
namespace {

// Round a finite value to an integer magnitude; returns false when it does not fit 64 bits.
bool round_to_integer(const Unpacked& a, int rm, uint64_t& magnitude, bool& inexact) {
  inexact = false;
  if (a.zero) {
    magnitude = 0;
    return true;
  }
  if (a.exp >= 0) {
    if (a.exp > 39) return false;
    magnitude = static_cast<uint64_t>(a.sig) << a.exp;
    return true;
  }
  bool round_bit;
  bool sticky;
  u128 kept = drop_bits(a.sig, -a.exp, round_bit, sticky);
  inexact = round_bit || sticky;
  if (round_up(a.sign, (kept & 1) != 0, round_bit, sticky, rm)) kept++;
  magnitude = static_cast<uint64_t>(kept);
  return true;
}

}  // namespace

FpResult fp_to_i32(uint32_t a_bits, int rm) {
  Unpacked a = unpack(a_bits);
  if (a.nan) return FpResult{0x7FFFFFFFu, FF_NV};
  if (a.inf) return FpResult{a.sign ? 0x80000000u : 0x7FFFFFFFu, FF_NV};
  uint64_t magnitude;
  bool inexact;
  bool fits = round_to_integer(a, rm, magnitude, inexact);
  uint64_t limit = a.sign ? 0x80000000ull : 0x7FFFFFFFull;
  if (!fits || magnitude > limit) return FpResult{a.sign ? 0x80000000u : 0x7FFFFFFFu, FF_NV};
  uint32_t value = static_cast<uint32_t>(magnitude);
  if (a.sign) value = 0u - value;
  return FpResult{value, static_cast<uint8_t>(inexact ? FF_NX : 0)};
}

FpResult fp_to_u32(uint32_t a_bits, int rm) {
  Unpacked a = unpack(a_bits);
  if (a.nan) return FpResult{0xFFFFFFFFu, FF_NV};
  if (a.inf) return FpResult{a.sign ? 0u : 0xFFFFFFFFu, FF_NV};
  uint64_t magnitude;
  bool inexact;
  bool fits = round_to_integer(a, rm, magnitude, inexact);
  if (fits && a.sign && magnitude != 0) return FpResult{0u, FF_NV};
  if (!fits || magnitude > 0xFFFFFFFFull) return FpResult{a.sign ? 0u : 0xFFFFFFFFu, FF_NV};
  return FpResult{static_cast<uint32_t>(magnitude), static_cast<uint8_t>(inexact ? FF_NX : 0)};
}

FpResult fp_from_i32(uint32_t a, int rm) {
  bool sign = (a >> 31) != 0;
  uint64_t magnitude = sign ? (0x100000000ull - a) : a;
  if (magnitude == 0) return FpResult{0, 0};
  return round_pack(sign, 0, magnitude, rm);
}

FpResult fp_from_u32(uint32_t a, int rm) {
  if (a == 0) return FpResult{0, 0};
  return round_pack(false, 0, a, rm);
}

// COMPARISONS
namespace {

// Ordered less-than on non-NaN values, with -0 equal to +0 unless zero_ordered is set.
bool less(uint32_t a, uint32_t b, bool zero_ordered) {
  bool a_sign = (a >> 31) != 0;
  bool b_sign = (b >> 31) != 0;
  uint32_t a_mag = a & 0x7FFFFFFFu;
  uint32_t b_mag = b & 0x7FFFFFFFu;
  if (a_mag == 0 && b_mag == 0) return zero_ordered && a_sign && !b_sign;
  if (a_sign != b_sign) return a_sign;
  return a_sign ? (a_mag > b_mag) : (a_mag < b_mag);
}

}  // namespace

FpResult fp_eq(uint32_t a, uint32_t b) {
  if (fp_is_nan(a) || fp_is_nan(b)) {
    return FpResult{0, static_cast<uint8_t>((fp_is_snan(a) || fp_is_snan(b)) ? FF_NV : 0)};
  }
  bool equal = a == b || ((a | b) & 0x7FFFFFFFu) == 0;
  return FpResult{equal ? 1u : 0u, 0};
}

FpResult fp_lt(uint32_t a, uint32_t b) {
  if (fp_is_nan(a) || fp_is_nan(b)) return FpResult{0, FF_NV};
  return FpResult{less(a, b, false) ? 1u : 0u, 0};
}

FpResult fp_le(uint32_t a, uint32_t b) {
  if (fp_is_nan(a) || fp_is_nan(b)) return FpResult{0, FF_NV};
  return FpResult{less(b, a, false) ? 0u : 1u, 0};
}

FpResult fp_min(uint32_t a, uint32_t b) {
  uint8_t flags = (fp_is_snan(a) || fp_is_snan(b)) ? FF_NV : 0;
  if (fp_is_nan(a) && fp_is_nan(b)) return FpResult{kCanonicalNan, flags};
  if (fp_is_nan(a)) return FpResult{b, flags};
  if (fp_is_nan(b)) return FpResult{a, flags};
  return FpResult{less(b, a, true) ? b : a, flags};
}

FpResult fp_max(uint32_t a, uint32_t b) {
  uint8_t flags = (fp_is_snan(a) || fp_is_snan(b)) ? FF_NV : 0;
  if (fp_is_nan(a) && fp_is_nan(b)) return FpResult{kCanonicalNan, flags};
  if (fp_is_nan(a)) return FpResult{b, flags};
  if (fp_is_nan(b)) return FpResult{a, flags};
  return FpResult{less(a, b, true) ? b : a, flags};
}

uint32_t fp_class(uint32_t bits) {
  Unpacked a = unpack(bits);
  if (a.nan) return fp_is_snan(bits) ? (1u << 8) : (1u << 9);
  if (a.inf) return a.sign ? (1u << 0) : (1u << 7);
  if (a.zero) return a.sign ? (1u << 3) : (1u << 4);
  if (a.field == 0) return a.sign ? (1u << 2) : (1u << 5);
  return a.sign ? (1u << 1) : (1u << 6);
}

}  // namespace sct
