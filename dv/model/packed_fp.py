from dataclasses import dataclass

NX, UF, OF, DZ, NV = 1, 2, 4, 8, 16
RNE, RTZ, RDN, RUP, RMM = range(5)

F32_CANONICAL_NAN = 0x7FC00000


@dataclass(frozen=True)
class Format:
    precision: int  # significand bits with the hidden one
    min_exp: int
    max_exp: int

    @property
    def frac_bits(self):
        return self.precision - 1

    @property
    def exp_bits(self):
        return (2 * (self.max_exp + 1)).bit_length() - 1

    @property
    def width(self):
        return 1 + self.exp_bits + self.frac_bits

    @property
    def bias(self):
        return self.max_exp

    @property
    def sign_bit(self):
        return 1 << (self.width - 1)

    @property
    def exp_ones(self):
        return (1 << self.exp_bits) - 1

    @property
    def inf(self):
        return self.exp_ones << self.frac_bits

    @property
    def quiet_bit(self):
        return 1 << (self.frac_bits - 1)

    @property
    def canonical_nan(self):
        return self.inf | self.quiet_bit

    @property
    def max_finite(self):
        return self.inf - 1


FP16 = Format(11, -14, 15)
BF16 = Format(8, -126, 127)
F32 = Format(24, -126, 127)


# CLASSIFICATION
def is_nan(fmt, x):
    return (x >> fmt.frac_bits) & fmt.exp_ones == fmt.exp_ones and x & (fmt.quiet_bit * 2 - 1) != 0


def is_snan(fmt, x):
    return is_nan(fmt, x) and not x & fmt.quiet_bit


def is_inf(fmt, x):
    return x & ~fmt.sign_bit == fmt.inf


def is_zero(fmt, x):
    return x & ~fmt.sign_bit == 0


def sign_of(fmt, x):
    return int(x & fmt.sign_bit != 0)


def finite_value(fmt, x):
    """(significand, exponent) with value = significand * 2^exponent, for a finite x."""
    field = (x >> fmt.frac_bits) & fmt.exp_ones
    frac = x & (fmt.quiet_bit * 2 - 1)
    if field == 0:
        return frac, fmt.min_exp - fmt.frac_bits
    return frac | (1 << fmt.frac_bits), field - fmt.bias - fmt.frac_bits


# ROUNDING
def _round_at(sign, sig, shift, rm):
    """sig >> shift rounded by rm, and whether bits were lost."""
    if shift <= 0:
        return sig << -shift, False
    kept = sig >> shift
    rest = sig & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if rm == RNE:
        up = rest > half or (rest == half and kept & 1)
    elif rm == RTZ:
        up = False
    elif rm == RDN:
        up = sign and rest != 0
    elif rm == RUP:
        up = not sign and rest != 0
    elif rm == RMM:
        up = rest >= half
    else:
        raise ValueError(rm)
    return kept + int(up), rest != 0


def round_value(fmt, sign, sig, exp, rm):
    """Round (-1)^sign * sig * 2^exp once into fmt, with tininess detected after rounding."""
    if sig == 0:
        return sign * fmt.sign_bit, 0
    lead = sig.bit_length() - 1 + exp
    lsb = max(lead - fmt.frac_bits, fmt.min_exp - fmt.frac_bits)
    kept, inexact = _round_at(sign, sig, lsb - exp, rm)
    if kept >> fmt.precision:
        kept >>= 1
        lsb += 1
    flags = NX if inexact else 0

    # Tininess on the value rounded with an unbounded exponent
    if lead < fmt.min_exp and inexact:
        unbounded, _ = _round_at(sign, sig, lead - fmt.frac_bits - exp, rm)
        rounded_lead = lead + (1 if unbounded >> fmt.precision else 0)
        if rounded_lead < fmt.min_exp:
            flags |= UF

    if kept >> fmt.frac_bits:
        top = lsb + fmt.frac_bits
        if top > fmt.max_exp:
            to_inf = rm in (RNE, RMM) or (rm == RDN and sign) or (rm == RUP and not sign)
            return sign * fmt.sign_bit | (fmt.inf if to_inf else fmt.max_finite), OF | NX
        field = top + fmt.bias
        return sign * fmt.sign_bit | field << fmt.frac_bits | (kept & (fmt.quiet_bit * 2 - 1)), flags
    return sign * fmt.sign_bit | kept, flags


# ARITHMETIC
def _exact_sum(terms):
    """Signed exact sum of (sign, sig, exp) terms as (sign, magnitude, exp)."""
    low = min(exp for _, _, exp in terms)
    total = sum((-sig if sign else sig) << (exp - low) for sign, sig, exp in terms)
    return int(total < 0), abs(total), low


def fma(fmt, a, b, c, rm, negate_product=False, negate_addend=False):
    """(a x b) + c with the RISC-V sign forms, rounded once."""
    nan_in = is_nan(fmt, a) or is_nan(fmt, b) or is_nan(fmt, c)
    invalid = is_snan(fmt, a) or is_snan(fmt, b) or is_snan(fmt, c)
    inf_times_zero = (is_inf(fmt, a) and is_zero(fmt, b)) or (is_zero(fmt, a) and is_inf(fmt, b))
    if inf_times_zero:
        return fmt.canonical_nan, NV
    if nan_in:
        return fmt.canonical_nan, NV if invalid else 0

    product_sign = sign_of(fmt, a) ^ sign_of(fmt, b) ^ int(negate_product)
    addend_sign = sign_of(fmt, c) ^ int(negate_addend)
    product_inf = is_inf(fmt, a) or is_inf(fmt, b)
    if product_inf and is_inf(fmt, c) and product_sign != addend_sign:
        return fmt.canonical_nan, NV
    if product_inf:
        return product_sign * fmt.sign_bit | fmt.inf, 0
    if is_inf(fmt, c):
        return addend_sign * fmt.sign_bit | fmt.inf, 0

    product_zero = is_zero(fmt, a) or is_zero(fmt, b)
    if product_zero and is_zero(fmt, c):
        sign = product_sign if product_sign == addend_sign else int(rm == RDN)
        return sign * fmt.sign_bit, 0
    terms = []
    if not product_zero:
        sig_a, exp_a = finite_value(fmt, a)
        sig_b, exp_b = finite_value(fmt, b)
        terms.append((product_sign, sig_a * sig_b, exp_a + exp_b))
    if not is_zero(fmt, c):
        sig_c, exp_c = finite_value(fmt, c)
        terms.append((addend_sign, sig_c, exp_c))
    sign, sig, exp = _exact_sum(terms)
    if sig == 0:
        return int(rm == RDN) * fmt.sign_bit, 0
    return round_value(fmt, sign, sig, exp, rm)


def add(fmt, a, b, rm, subtract=False):
    nan_in = is_nan(fmt, a) or is_nan(fmt, b)
    if nan_in:
        return fmt.canonical_nan, NV if is_snan(fmt, a) or is_snan(fmt, b) else 0
    sign_a = sign_of(fmt, a)
    sign_b = sign_of(fmt, b) ^ int(subtract)
    if is_inf(fmt, a) and is_inf(fmt, b) and sign_a != sign_b:
        return fmt.canonical_nan, NV
    if is_inf(fmt, a):
        return a, 0
    if is_inf(fmt, b):
        return sign_b * fmt.sign_bit | fmt.inf, 0
    if is_zero(fmt, a) and is_zero(fmt, b):
        sign = sign_a if sign_a == sign_b else int(rm == RDN)
        return sign * fmt.sign_bit, 0
    terms = []
    for sign, x in ((sign_a, a), (sign_b, b)):
        if not is_zero(fmt, x):
            sig, exp = finite_value(fmt, x)
            terms.append((sign, sig, exp))
    sign, sig, exp = _exact_sum(terms)
    if sig == 0:
        return int(rm == RDN) * fmt.sign_bit, 0
    return round_value(fmt, sign, sig, exp, rm)


def mul(fmt, a, b, rm):
    if (is_inf(fmt, a) and is_zero(fmt, b)) or (is_zero(fmt, a) and is_inf(fmt, b)):
        return fmt.canonical_nan, NV
    if is_nan(fmt, a) or is_nan(fmt, b):
        return fmt.canonical_nan, NV if is_snan(fmt, a) or is_snan(fmt, b) else 0
    sign = sign_of(fmt, a) ^ sign_of(fmt, b)
    if is_inf(fmt, a) or is_inf(fmt, b):
        return sign * fmt.sign_bit | fmt.inf, 0
    if is_zero(fmt, a) or is_zero(fmt, b):
        return sign * fmt.sign_bit, 0
    sig_a, exp_a = finite_value(fmt, a)
    sig_b, exp_b = finite_value(fmt, b)
    return round_value(fmt, sign, sig_a * sig_b, exp_a + exp_b, rm)


# CONVERSIONS
def narrow(fmt, x, rm):
    """binary32 x rounded into fmt."""
    if is_nan(F32, x):
        return fmt.canonical_nan, NV if is_snan(F32, x) else 0
    sign = sign_of(F32, x)
    if is_inf(F32, x):
        return sign * fmt.sign_bit | fmt.inf, 0
    if is_zero(F32, x):
        return sign * fmt.sign_bit, 0
    sig, exp = finite_value(F32, x)
    return round_value(fmt, sign, sig, exp, rm)


def widen(fmt, x):
    """fmt x as binary32, exactly."""
    if is_nan(fmt, x):
        return F32_CANONICAL_NAN, NV if is_snan(fmt, x) else 0
    sign = sign_of(fmt, x)
    if is_inf(fmt, x):
        return sign << 31 | F32.inf, 0
    if is_zero(fmt, x):
        return sign << 31, 0
    sig, exp = finite_value(fmt, x)
    value, flags = round_value(F32, sign, sig, exp, RNE)
    assert flags == 0, "widening must be exact"
    return value, 0


# COMPARES, MINIMUM AND MAXIMUM, SIGN INJECTION
def _less(fmt, a, b, zero_ordered):
    """a < b for non-NaN values; with zero_ordered, -0 is below +0."""
    if is_zero(fmt, a) and is_zero(fmt, b):
        return zero_ordered and sign_of(fmt, a) and not sign_of(fmt, b)
    key = lambda x: -(x & ~fmt.sign_bit) if sign_of(fmt, x) else x  # noqa: E731
    return key(a) < key(b)


def compare(fmt, op, a, b):
    """feq, flt or fle as (0 or 1, flags)."""
    if is_nan(fmt, a) or is_nan(fmt, b):
        signaling = is_snan(fmt, a) or is_snan(fmt, b)
        return 0, NV if op != "eq" or signaling else 0
    equal = a == b or (is_zero(fmt, a) and is_zero(fmt, b))
    if op == "eq":
        return int(equal), 0
    less = _less(fmt, a, b, False)
    return int(less or (op == "le" and equal)), 0


def minmax(fmt, op, a, b):
    flags = NV if is_snan(fmt, a) or is_snan(fmt, b) else 0
    if is_nan(fmt, a) and is_nan(fmt, b):
        return fmt.canonical_nan, flags
    if is_nan(fmt, a):
        return b, flags
    if is_nan(fmt, b):
        return a, flags
    a_less = _less(fmt, a, b, True)
    if op == "min":
        return (a if a_less else b), flags
    return (b if a_less else a), flags


def sign_inject(fmt, op, a, b):
    magnitude = a & ~fmt.sign_bit
    if op == "sgnj":
        sign = b & fmt.sign_bit
    elif op == "sgnjn":
        sign = ~b & fmt.sign_bit
    else:
        sign = (a ^ b) & fmt.sign_bit
    return magnitude | sign, 0


# PACKED INSTRUCTIONS
FUSED = {"fmadd": (False, False), "fmsub": (False, True), "fnmsub": (True, False), "fnmadd": (True, True)}


def element(x, index):
    return (x >> (16 * index)) & 0xFFFF


def packed(fmt, op, rm, rs1, rs2, rd, select=0):
    """Result register and flags of one lane of a packed instruction; rd is the old destination
    (the addend of the fused forms) and select the element that fcvt.s.p widens."""
    if op == "fcvt.s.p":
        return widen(fmt, element(rs1, select))
    if op == "fcvt.p.s":
        low, low_flags = narrow(fmt, rs1, rm)
        high, high_flags = narrow(fmt, rs2, rm)
        return high << 16 | low, low_flags | high_flags
    result = 0
    flags = 0
    for index in range(2):
        a, b, c = element(rs1, index), element(rs2, index), element(rd, index)
        if op in FUSED:
            value, raised = fma(fmt, a, b, c, rm, *FUSED[op])
        elif op in ("fadd", "fsub"):
            value, raised = add(fmt, a, b, rm, op == "fsub")
        elif op == "fmul":
            value, raised = mul(fmt, a, b, rm)
        elif op in ("fsgnj", "fsgnjn", "fsgnjx"):
            value, raised = sign_inject(fmt, op[1:], a, b)
        elif op in ("fmin", "fmax"):
            value, raised = minmax(fmt, op[1:], a, b)
        elif op in ("feq", "flt", "fle"):
            value, raised = compare(fmt, op[1:], a, b)
            result |= value << index
            flags |= raised
            continue
        else:
            raise ValueError(op)
        result |= value << (16 * index)
        flags |= raised
    return result, flags
