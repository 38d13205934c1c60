import struct
from fractions import Fraction

import softfloatpy as sf

import mma_oracle as mo

ROUNDING = {
    mo.RNE: sf.RoundingMode.NEAR_EVEN,
    mo.RTZ: sf.RoundingMode.MIN_MAG,
    mo.RDN: sf.RoundingMode.MIN,
    mo.RUP: sf.RoundingMode.MAX,
    mo.RMM: sf.RoundingMode.NEAR_MAX_MAG,
}
FLAG_BITS = [
    (sf.ExceptionFlag.INVALID, mo.NV),
    (sf.ExceptionFlag.INFINITE, mo.DZ),
    (sf.ExceptionFlag.OVERFLOW, mo.OF),
    (sf.ExceptionFlag.UNDERFLOW, mo.UF),
    (sf.ExceptionFlag.INEXACT, mo.NX),
]
LARGEST = Fraction(2**24 - 1, 2**23) * 2**127
SMALLEST_NORMAL = Fraction(1, 2**126)


class CheckError(Exception):
    pass


# SOFTFLOAT
def _f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def _flags():
    raw = sf.get_exception_flags()
    return sum(bit for flag, bit in FLAG_BITS if raw & int(flag))


def softfloat_fma(a, b, c, rm):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    result = _bits(sf.f32_mul_add(_f32(a), _f32(b), _f32(c)))
    return result, _flags()


def check_softfloat_nans():
    """Only the RISC-V build of SoftFloat answers these with the canonical NaN and NV."""
    cases = [("sNaN x 1 + 0", 0x7F800001, 0x3F800000, 0), ("infinity x 0 + qNaN", 0x7F800000, 0, 0x7FC00001)]
    for name, a, b, c in cases:
        got = softfloat_fma(a, b, c, mo.RNE)
        if got != (mo.CANONICAL_NAN, mo.NV):
            raise CheckError(f"softfloat {name} gives {got[0]:08x} flags {got[1]:02x}, not 7fc00000 with NV")


def widen(fmt, bits):
    if fmt == mo.BF16:
        return bits << 16
    return _bits(sf.f16_to_f32(sf.Float16.from_bytes(bits.to_bytes(2, "big"))))


# EXACT RATIONAL SUM
def value(fmt, bits):
    width = 1 + fmt.exp_bits + fmt.frac_bits
    bias = (1 << (fmt.exp_bits - 1)) - 1
    field = bits >> fmt.frac_bits & ((1 << fmt.exp_bits) - 1)
    frac = bits & ((1 << fmt.frac_bits) - 1)
    if field:
        magnitude = Fraction(frac + (1 << fmt.frac_bits), 1 << fmt.frac_bits) * Fraction(2) ** (field - bias)
    else:
        magnitude = Fraction(frac, 1 << fmt.frac_bits) * Fraction(2) ** (1 - bias)
    return -magnitude if bits >> (width - 1) else magnitude


def negative(fmt, bits):
    return bits >> (fmt.exp_bits + fmt.frac_bits) & 1


def exact_rounding(fmt, a_row, b_column, c, rm):
    """The exact dot product rounded once, for finite inputs; returns (bits, flags)."""
    total = sum(value(fmt, a) * value(fmt, b) for a, b in zip(a_row, b_column)) + value(mo.BINARY32, c)
    if total == 0:
        zero_signs = [negative(fmt, a) ^ negative(fmt, b) for a, b in zip(a_row, b_column)
                      if value(fmt, a) == 0 or value(fmt, b) == 0]
        if value(mo.BINARY32, c) == 0:
            zero_signs.append(c >> 31)
        if len(zero_signs) == 9:
            sign = all(zero_signs) or (rm == mo.RDN and any(zero_signs))
        else:
            sign = rm == mo.RDN
        return (0x80000000 if sign else 0), 0
    below = total < 0
    magnitude = abs(total)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    while Fraction(2) ** exponent > magnitude:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1

    def nearest(step):
        scaled = magnitude / step
        low = scaled.numerator // scaled.denominator
        rest = scaled - low
        if rm == mo.RNE:
            up = rest > Fraction(1, 2) or (rest == Fraction(1, 2) and low % 2 == 1)
        elif rm == mo.RMM:
            up = rest >= Fraction(1, 2)
        elif rm == mo.RTZ:
            up = False
        elif rm == mo.RDN:
            up = below and rest != 0
        else:
            up = not below and rest != 0
        return (low + up) * step, rest != 0

    unbounded, _ = nearest(Fraction(2) ** (exponent - 23))
    tiny = unbounded < SMALLEST_NORMAL
    rounded, inexact = nearest(Fraction(2) ** max(exponent - 23, -149))
    flags = mo.NX if inexact else 0
    if tiny and inexact:
        flags |= mo.UF
    if rounded > LARGEST:
        return mo.overflow_result(below, rm), mo.OF | mo.NX
    bits = struct.unpack(">I", struct.pack(">f", float(rounded)))[0]
    return bits | (0x80000000 if below else 0), flags


# RUN ON ONE OUTPUT
def finite_inputs(fmt, a_row, b_column, c):
    ops = [mo.unpack(fmt, x) for x in a_row + b_column] + [mo.unpack(mo.BINARY32, c)]
    return all(op.kind in ("zero", "finite") for op in ops)


class CrossCheck:
    def __init__(self):
        check_softfloat_nans()
        self.exact = 0
        self.softfloat = 0

    def output(self, fmt, a_row, b_column, c, rm, got):
        if got.dropped or not finite_inputs(fmt, a_row, b_column, c):
            return
        expected = exact_rounding(fmt, a_row, b_column, c, rm)
        if expected != (got.bits, got.flags):
            raise CheckError(f"{fmt.name} rm {rm} A {a_row} B {b_column} C {c:08x}: model "
                             f"{got.bits:08x}/{got.flags:02x}, exact sum {expected[0]:08x}/{expected[1]:02x}")
        self.exact += 1
        if got.products != 1:
            return
        index = next(k for k in range(mo.TILE)
                     if mo.unpack(fmt, a_row[k]).kind == "finite" and mo.unpack(fmt, b_column[k]).kind == "finite")
        expected = softfloat_fma(widen(fmt, a_row[index]), widen(fmt, b_column[index]), c, rm)
        if expected != (got.bits, got.flags):
            raise CheckError(f"{fmt.name} rm {rm} {a_row[index]:04x} x {b_column[index]:04x} + {c:08x}: model "
                             f"{got.bits:08x}/{got.flags:02x}, softfloat {expected[0]:08x}/{expected[1]:02x}")
        self.softfloat += 1
