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

// PACKED FP16 AND BF16
namespace {

struct Element {
  bool sign;
  bool nan;
  bool snan;
  bool inf;
  bool zero;
  uint64_t sig;  // finite non-zero only
  int exp;       // value = sig * 2^exp
};

struct Layout {
  int frac_bits;
  int exp_bits;
  uint32_t sign_bit;
  uint32_t exp_ones;
  uint32_t frac_mask;
  uint32_t inf;
  uint32_t quiet;
};

Layout layout(const FpFormat& format) {
  Layout l{};
  l.frac_bits = format.precision - 1;
  l.exp_bits = msb(static_cast<u128>(2 * (format.max_exp + 1)));
  l.sign_bit = 1u << (l.exp_bits + l.frac_bits);
  l.exp_ones = (1u << l.exp_bits) - 1;
  l.frac_mask = (1u << l.frac_bits) - 1;
  l.inf = l.exp_ones << l.frac_bits;
  l.quiet = 1u << (l.frac_bits - 1);
  return l;
}

Element split(const FpFormat& format, uint32_t bits) {
  Layout l = layout(format);
  Element e{};
  uint32_t field = (bits >> l.frac_bits) & l.exp_ones;
  uint32_t frac = bits & l.frac_mask;
  e.sign = (bits & l.sign_bit) != 0;
  e.nan = field == l.exp_ones && frac != 0;
  e.snan = e.nan && (frac & l.quiet) == 0;
  e.inf = field == l.exp_ones && frac == 0;
  e.zero = field == 0 && frac == 0;
  if (field == 0) {
    e.sig = frac;
    e.exp = format.min_exp - l.frac_bits;
  } else {
    e.sig = frac | (1u << l.frac_bits);
    e.exp = static_cast<int>(field) - format.max_exp - l.frac_bits;
  }
  return e;
}

uint32_t canonical_nan(const FpFormat& format) {
  Layout l = layout(format);
  return l.inf | l.quiet;
}

uint32_t signed_bit(const FpFormat& format, bool sign) { return sign ? layout(format).sign_bit : 0u; }

FpResult format_nan(const FpFormat& format, bool invalid) {
  return FpResult{canonical_nan(format), static_cast<uint8_t>(invalid ? FF_NV : 0)};
}

FpResult round_term(const FpFormat& format, const Term& term, int rm) {
  Layout l = layout(format);
  FpResult result{signed_bit(format, term.sign), 0};
  u128 sig = term.sig;
  int exp = term.exp;
  int lead = msb(sig) + exp;
  int lsb_exp = lead - l.frac_bits;
  if (lsb_exp < format.min_exp - l.frac_bits) lsb_exp = format.min_exp - l.frac_bits;

  bool round_bit;
  bool sticky;
  u128 kept = drop_bits(sig, lsb_exp - exp, round_bit, sticky);
  bool inexact = round_bit || sticky;
  if (round_up(term.sign, (kept & 1) != 0, round_bit, sticky, rm)) kept++;
  if (kept >> format.precision) {
    kept >>= 1;
    lsb_exp++;
  }

  // tininess with an unbounded exponent
  if (lead < format.min_exp && inexact) {
    bool tiny_round;
    bool tiny_sticky;
    u128 unbounded = drop_bits(sig, lead - l.frac_bits - exp, tiny_round, tiny_sticky);
    if (round_up(term.sign, (unbounded & 1) != 0, tiny_round, tiny_sticky, rm)) unbounded++;
    int rounded_lead = lead + ((unbounded >> format.precision) != 0 ? 1 : 0);
    if (rounded_lead < format.min_exp) result.flags |= FF_UF;
  }
  if (inexact) result.flags |= FF_NX;

  if (kept >> l.frac_bits) {
    int top = lsb_exp + l.frac_bits;
    if (top > format.max_exp) {
      bool to_inf = rm == RM_RNE || rm == RM_RMM || (rm == RM_RDN && term.sign) || (rm == RM_RUP && !term.sign);
      result.value |= to_inf ? l.inf : l.inf - 1;
      result.flags = FF_OF | FF_NX;
      return result;
    }
    result.value |= (static_cast<uint32_t>(top + format.max_exp) << l.frac_bits) |
                    (static_cast<uint32_t>(kept) & l.frac_mask);
  } else {
    result.value |= static_cast<uint32_t>(kept);
  }
  return result;
}

FpResult element_fma(const FpFormat& format, uint32_t a_bits, uint32_t b_bits, uint32_t c_bits,
                     bool negate_product, bool negate_addend, int rm) {
  Element a = split(format, a_bits);
  Element b = split(format, b_bits);
  Element c = split(format, c_bits);
  if ((a.inf && b.zero) || (a.zero && b.inf)) return format_nan(format, true);
  if (a.nan || b.nan || c.nan) return format_nan(format, a.snan || b.snan || c.snan);

  Layout l = layout(format);
  bool product_sign = a.sign != b.sign ? !negate_product : negate_product;
  bool addend_sign = c.sign != negate_addend;
  bool product_inf = a.inf || b.inf;
  if (product_inf && c.inf && product_sign != addend_sign) return format_nan(format, true);
  if (product_inf) return FpResult{signed_bit(format, product_sign) | l.inf, 0};
  if (c.inf) return FpResult{signed_bit(format, addend_sign) | l.inf, 0};

  bool product_zero = a.zero || b.zero;
  if (product_zero && c.zero) {
    bool sign = product_sign == addend_sign ? product_sign : rm == RM_RDN;
    return FpResult{signed_bit(format, sign), 0};
  }
  Term product{product_sign, a.exp + b.exp, static_cast<u128>(a.sig) * b.sig};
  Term addend{addend_sign, c.exp, c.sig};
  if (c.zero) return round_term(format, product, rm);
  if (product_zero) return round_term(format, addend, rm);
  Term sum = add_terms(product, addend);
  if (sum.sig == 0) return FpResult{signed_bit(format, rm == RM_RDN), 0};
  return round_term(format, sum, rm);
}

FpResult element_add(const FpFormat& format, uint32_t a_bits, uint32_t b_bits, bool subtract, int rm) {
  // a x 1 is exact, so the sum is the fused form with a unit product
  uint32_t one = static_cast<uint32_t>(format.max_exp) << layout(format).frac_bits;
  return element_fma(format, a_bits, one, b_bits, false, subtract, rm);
}

FpResult element_mul(const FpFormat& format, uint32_t a_bits, uint32_t b_bits, int rm) {
  Element a = split(format, a_bits);
  Element b = split(format, b_bits);
  if ((a.inf && b.zero) || (a.zero && b.inf)) return format_nan(format, true);
  if (a.nan || b.nan) return format_nan(format, a.snan || b.snan);
  bool sign = a.sign != b.sign;
  if (a.inf || b.inf) return FpResult{signed_bit(format, sign) | layout(format).inf, 0};
  if (a.zero || b.zero) return FpResult{signed_bit(format, sign), 0};
  return round_term(format, Term{sign, a.exp + b.exp, static_cast<u128>(a.sig) * b.sig}, rm);
}

// Ordered less-than on non-NaN elements, -0 below +0 only with zero_ordered.
bool element_less(const FpFormat& format, uint32_t a, uint32_t b, bool zero_ordered) {
  Layout l = layout(format);
  bool a_sign = (a & l.sign_bit) != 0;
  bool b_sign = (b & l.sign_bit) != 0;
  uint32_t a_mag = a & (l.sign_bit - 1);
  uint32_t b_mag = b & (l.sign_bit - 1);
  if (a_mag == 0 && b_mag == 0) return zero_ordered && a_sign && !b_sign;
  if (a_sign != b_sign) return a_sign;
  return a_sign ? a_mag > b_mag : a_mag < b_mag;
}

FpResult element_compare(const FpFormat& format, PackedOp op, uint32_t a_bits, uint32_t b_bits) {
  Element a = split(format, a_bits);
  Element b = split(format, b_bits);
  if (a.nan || b.nan) {
    bool invalid = op != PackedOp::FEQ || a.snan || b.snan;
    return FpResult{0, static_cast<uint8_t>(invalid ? FF_NV : 0)};
  }
  bool equal = a_bits == b_bits || (a.zero && b.zero);
  if (op == PackedOp::FEQ) return FpResult{equal ? 1u : 0u, 0};
  bool less = element_less(format, a_bits, b_bits, false);
  return FpResult{(less || (op == PackedOp::FLE && equal)) ? 1u : 0u, 0};
}

FpResult element_minmax(const FpFormat& format, bool maximum, uint32_t a_bits, uint32_t b_bits) {
  Element a = split(format, a_bits);
  Element b = split(format, b_bits);
  uint8_t flags = (a.snan || b.snan) ? FF_NV : 0;
  if (a.nan && b.nan) return FpResult{canonical_nan(format), flags};
  if (a.nan) return FpResult{b_bits, flags};
  if (b.nan) return FpResult{a_bits, flags};
  bool a_less = element_less(format, a_bits, b_bits, true);
  return FpResult{(a_less != maximum) ? a_bits : b_bits, flags};
}

FpResult narrow(const FpFormat& format, uint32_t bits, int rm) {
  Unpacked x = unpack(bits);
  if (x.nan) return format_nan(format, fp_is_snan(bits));
  if (x.inf) return FpResult{signed_bit(format, x.sign) | layout(format).inf, 0};
  if (x.zero) return FpResult{signed_bit(format, x.sign), 0};
  return round_term(format, Term{x.sign, x.exp, x.sig}, rm);
}

FpResult widen(const FpFormat& format, uint32_t bits) {
  Element x = split(format, bits);
  if (x.nan) return FpResult{kCanonicalNan, static_cast<uint8_t>(x.snan ? FF_NV : 0)};
  if (x.inf) return FpResult{signed_inf(x.sign), 0};
  if (x.zero) return FpResult{signed_zero(x.sign), 0};
  return round_pack(x.sign, x.exp, x.sig, RM_RNE);
}

}  // namespace

FpResult fp_round_format(const FpFormat& format, bool sign, int exp, uint64_t sig, int rm) {
  if (sig == 0) return FpResult{signed_bit(format, sign), 0};
  return round_term(format, Term{sign, exp, sig}, rm);
}

FpResult fp_packed(PackedOp op, const FpFormat& format, int rm, uint32_t rs1, uint32_t rs2, uint32_t rd,
                   int select) {
  if (op == PackedOp::WIDEN) return widen(format, (rs1 >> (16 * (select & 1))) & 0xFFFF);
  if (op == PackedOp::NARROW) {
    FpResult low = narrow(format, rs1, rm);
    FpResult high = narrow(format, rs2, rm);
    return FpResult{(high.value << 16) | low.value, static_cast<uint8_t>(low.flags | high.flags)};
  }
  FpResult out{0, 0};
  for (int index = 0; index < 2; index++) {
    uint32_t a = (rs1 >> (16 * index)) & 0xFFFF;
    uint32_t b = (rs2 >> (16 * index)) & 0xFFFF;
    uint32_t c = (rd >> (16 * index)) & 0xFFFF;
    uint32_t sign = layout(format).sign_bit;
    FpResult r{0, 0};
    switch (op) {
      case PackedOp::FADD: r = element_add(format, a, b, false, rm); break;
      case PackedOp::FSUB: r = element_add(format, a, b, true, rm); break;
      case PackedOp::FMUL: r = element_mul(format, a, b, rm); break;
      case PackedOp::FMADD: r = element_fma(format, a, b, c, false, false, rm); break;
      case PackedOp::FMSUB: r = element_fma(format, a, b, c, false, true, rm); break;
      case PackedOp::FNMSUB: r = element_fma(format, a, b, c, true, false, rm); break;
      case PackedOp::FNMADD: r = element_fma(format, a, b, c, true, true, rm); break;
      case PackedOp::FSGNJ: r.value = (a & ~sign) | (b & sign); break;
      case PackedOp::FSGNJN: r.value = (a & ~sign) | (~b & sign); break;
      case PackedOp::FSGNJX: r.value = a ^ (b & sign); break;
      case PackedOp::FMIN: r = element_minmax(format, false, a, b); break;
      case PackedOp::FMAX: r = element_minmax(format, true, a, b); break;
      case PackedOp::FLE:
      case PackedOp::FLT:
      case PackedOp::FEQ:
        r = element_compare(format, op, a, b);
        out.value |= r.value << index;
        out.flags |= r.flags;
        continue;
      default: break;
    }
    out.value |= (r.value & 0xFFFF) << (16 * index);
    out.flags |= r.flags;
  }
  return out;
}

}  // namespace sct
