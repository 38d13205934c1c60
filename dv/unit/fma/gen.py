#!/usr/bin/env python3
import random
import struct
import sys
from pathlib import Path

import softfloatpy as sf

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import packed_fp as pf  # noqa: E402
import packed_ref as pr  # noqa: E402

SEED = 1
WARP = 32
CANONICAL_NAN = 0x7FC00000

FUNCS = {
    "FMADD": 0, "FMSUB": 1, "FNMSUB": 2, "FNMADD": 3, "FADD": 4, "FSUB": 5, "FMUL": 6,
    "FSGNJ": 7, "FSGNJN": 8, "FSGNJX": 9, "FMIN": 10, "FMAX": 11, "FCVT_WS": 12,
    "FCVT_WUS": 13, "FCVT_SW": 14, "FCVT_SWU": 15, "FMV_XW": 16, "FMV_WX": 17,
    "FEQ": 18, "FLT": 19, "FLE": 20, "FCLASS": 21,
}
INT_RESULT = {"FCVT_WS", "FCVT_WUS", "FMV_XW", "FEQ", "FLT", "FLE", "FCLASS"}

# Packed operations of the FMA pipe; imm bit 0 selects BF16 and bit 1 the widened element.
PACKED_FUNCS = {
    "fmadd": 32, "fmsub": 33, "fnmsub": 34, "fnmadd": 35, "fadd": 36, "fsub": 37, "fmul": 38,
    "fsgnj": 39, "fsgnjn": 40, "fsgnjx": 41, "fmin": 42, "fmax": 43, "fcvt.p.s": 44, "fcvt.s.p": 45,
    "feq": 46, "flt": 47, "fle": 48,
}
PACKED_ROUNDED = {"fmadd", "fmsub", "fnmsub", "fnmadd", "fadd", "fsub", "fmul", "fcvt.p.s"}
FORMATS = [("h2", pf.FP16, 0), ("bf2", pf.BF16, 1)]
ARITH = ["FMADD", "FMSUB", "FNMSUB", "FNMADD", "FADD", "FSUB", "FMUL",
         "FCVT_WS", "FCVT_WUS", "FCVT_SW", "FCVT_SWU"]
SIMPLE = ["FSGNJ", "FSGNJN", "FSGNJX", "FMIN", "FMAX", "FMV_XW", "FMV_WX",
          "FEQ", "FLT", "FLE", "FCLASS"]

ROUNDING = {
    0: sf.RoundingMode.NEAR_EVEN,
    1: sf.RoundingMode.MIN_MAG,
    2: sf.RoundingMode.MIN,
    3: sf.RoundingMode.MAX,
    4: sf.RoundingMode.NEAR_MAX_MAG,
}

# softfloat flag enum to RISC-V fflags bits (NV DZ OF UF NX)
FLAG_BITS = [
    (sf.ExceptionFlag.INVALID, 0x10),
    (sf.ExceptionFlag.INFINITE, 0x08),
    (sf.ExceptionFlag.OVERFLOW, 0x04),
    (sf.ExceptionFlag.UNDERFLOW, 0x02),
    (sf.ExceptionFlag.INEXACT, 0x01),
]

SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
    0x7FA00000, 0xFF800001, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000,
    0x3F000000, 0x33800000, 0x4B800000, 0x00400000, 0x7F000000, 0x3FFFFFFF,
]

INT_SPECIALS = [
    0, 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x01000000, 0x01000001, 0x01000003,
    0x02000002, 0x02000006, 0x7FFFFFC0, 0x7FFFFFBF, 0xFEFFFFFF, 0x00FFFFFF, 0xFF000001,
]


def bits_to_f32(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def f32_to_bits(v):
    return int.from_bytes(v.to_bytes(), "big")


def riscv_flags():
    raw = sf.get_exception_flags()
    out = 0
    for flag, bit in FLAG_BITS:
        if raw & int(flag):
            out |= bit
    return out


def is_nan(x):
    return (x & 0x7F800000) == 0x7F800000 and (x & 0x007FFFFF) != 0


def is_snan(x):
    return is_nan(x) and not (x & 0x00400000)


def canon(x):
    return CANONICAL_NAN if is_nan(x) else x


def fclass(x):
    sign = x >> 31
    exp = (x >> 23) & 0xFF
    frac = x & 0x7FFFFF
    if exp == 0xFF:
        if frac:
            return 1 << 9 if frac & 0x400000 else 1 << 8
        return 1 << 0 if sign else 1 << 7
    if exp == 0:
        if frac == 0:
            return 1 << 3 if sign else 1 << 4
        return 1 << 2 if sign else 1 << 5
    return 1 << 1 if sign else 1 << 6


def ordered_less(a, b):
    """a < b for non-NaN values with -0 below +0."""
    if (a | b) & 0x7FFFFFFF == 0:
        return a == 0x80000000 and b == 0
    return sf.f32_lt_quiet(bits_to_f32(a), bits_to_f32(b))


def reference(func, rm, a, b, c):
    """Expected (result, fflags) of one lane."""
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    fa, fb, fc = bits_to_f32(a), bits_to_f32(b), bits_to_f32(c)
    neg = lambda x: bits_to_f32(x ^ 0x80000000)
    if func == "FMADD":
        r = canon(f32_to_bits(sf.f32_mul_add(fa, fb, fc)))
    elif func == "FMSUB":
        r = canon(f32_to_bits(sf.f32_mul_add(fa, fb, neg(c))))
    elif func == "FNMSUB":
        r = canon(f32_to_bits(sf.f32_mul_add(neg(a), fb, fc)))
    elif func == "FNMADD":
        r = canon(f32_to_bits(sf.f32_mul_add(neg(a), fb, neg(c))))
    elif func == "FADD":
        r = canon(f32_to_bits(sf.f32_add(fa, fb)))
    elif func == "FSUB":
        r = canon(f32_to_bits(sf.f32_sub(fa, fb)))
    elif func == "FMUL":
        r = canon(f32_to_bits(sf.f32_mul(fa, fb)))
    elif func == "FSGNJ":
        r = (b & 0x80000000) | (a & 0x7FFFFFFF)
    elif func == "FSGNJN":
        r = (~b & 0x80000000) | (a & 0x7FFFFFFF)
    elif func == "FSGNJX":
        r = ((a ^ b) & 0x80000000) | (a & 0x7FFFFFFF)
    elif func in ("FMIN", "FMAX"):
        if is_snan(a) or is_snan(b):
            sf.set_exception_flags(int(sf.ExceptionFlag.INVALID))
        if is_nan(a) and is_nan(b):
            r = CANONICAL_NAN
        elif is_nan(a):
            r = b
        elif is_nan(b):
            r = a
        elif ordered_less(a, b) == (func == "FMIN"):
            r = a
        else:
            r = b
    elif func == "FCVT_WS":
        r = sf.f32_to_i32(fa, ROUNDING[rm], True).to_int() & 0xFFFFFFFF
        if riscv_flags() & 0x10:
            r = 0x80000000 if (a >> 31) and not is_nan(a) else 0x7FFFFFFF
    elif func == "FCVT_WUS":
        r = sf.f32_to_ui32(fa, ROUNDING[rm], True).to_int()
        if riscv_flags() & 0x10:
            r = 0 if (a >> 31) and not is_nan(a) else 0xFFFFFFFF
    elif func == "FCVT_SW":
        r = f32_to_bits(sf.i32_to_f32(sf.Int32.from_int(a - (1 << 32) if a >> 31 else a)))
    elif func == "FCVT_SWU":
        r = f32_to_bits(sf.ui32_to_f32(sf.UInt32.from_int(a)))
    elif func in ("FMV_XW", "FMV_WX"):
        r = a
    elif func == "FEQ":
        r = int(sf.f32_eq(fa, fb))
    elif func == "FLT":
        r = int(sf.f32_lt(fa, fb))
    elif func == "FLE":
        r = int(sf.f32_le(fa, fb))
    elif func == "FCLASS":
        r = fclass(a)
    else:
        raise ValueError(func)
    return r, riscv_flags()


# OPERANDS
def rand_float(rng):
    pick = rng.random()
    if pick < 0.10:
        return rng.choice(SPECIALS)
    sign = rng.getrandbits(1) << 31
    if pick < 0.45:
        exp = rng.randint(1, 254)
    elif pick < 0.60:
        exp = rng.randint(0, 24)  # subnormal and near the underflow boundary
    elif pick < 0.70:
        exp = rng.randint(230, 254)  # near overflow
    else:
        exp = rng.randint(100, 154)
    frac = rng.getrandbits(23)
    if rng.random() < 0.15:
        frac = rng.choice([0, 0x7FFFFF, 1, 0x400000, frac & 0x7FFF00])
    return sign | (exp << 23) | frac


def near(x, rng):
    """A value a few units in the last place from x, same sign."""
    mag = (x & 0x7FFFFFFF) + rng.randint(-3, 3)
    mag = min(max(mag, 0), 0x7F7FFFFF)
    return (x & 0x80000000) | mag


def fma_operands(rng, func):
    a = rand_float(rng)
    b = rand_float(rng)
    c = rand_float(rng)
    mode = rng.random()
    if mode < 0.25:
        # Exponents close together so cancellation and carries happen
        e = rng.randint(20, 230)
        a = (a & 0x807FFFFF) | (e << 23)
        b = (b & 0x807FFFFF) | (rng.randint(120, 134) << 23)
        c = (c & 0x807FFFFF) | (max(1, min(254, e + rng.randint(-30, 30))) << 23)
    elif mode < 0.45:
        # Addend cancels the product to within a few units
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        sf.set_exception_flags(0)
        product = f32_to_bits(sf.f32_mul(bits_to_f32(a), bits_to_f32(b)))
        if not is_nan(product):
            c = near(product ^ 0x80000000, rng)
    elif mode < 0.55:
        # Halfway and near-halfway sums
        a = (rng.getrandbits(1) << 31) | (rng.randint(1, 254) << 23) | rng.getrandbits(23)
        ea = (a >> 23) & 0xFF
        b = 0x3F800000
        shift = rng.randint(22, 26)
        ec = max(1, ea - shift)
        c = (rng.getrandbits(1) << 31) | (ec << 23) | rng.choice([0, 1, 0x7FFFFF, 0x400000])
    elif mode < 0.62:
        # Products of small numbers near the subnormal range
        a = (a & 0x807FFFFF) | (rng.randint(0, 70) << 23)
        b = (b & 0x807FFFFF) | (rng.randint(40, 100) << 23)
        c = (c & 0x807FFFFF) | (rng.randint(0, 3) << 23)
    if func in ("FADD", "FSUB"):
        b = c
    return a, b, c


def int_operand(rng):
    pick = rng.random()
    if pick < 0.15:
        return rng.choice(INT_SPECIALS)
    if pick < 0.5:
        width = rng.randint(1, 32)
        v = rng.getrandbits(width)
        return (-v) & 0xFFFFFFFF if rng.random() < 0.5 else v
    return rng.getrandbits(32)


def ftoi_operand(rng):
    pick = rng.random()
    if pick < 0.1:
        return rng.choice(SPECIALS)
    sign = rng.getrandbits(1) << 31
    if pick < 0.5:
        exp = rng.randint(120, 160)
        frac = rng.getrandbits(23)
        if rng.random() < 0.3:
            # Exact and half integers
            frac &= ~((1 << max(0, 149 - exp)) - 1) & 0x7FFFFF if exp < 150 else frac
        return sign | (exp << 23) | frac
    if pick < 0.6:
        return sign | (rng.choice([157, 158, 159]) << 23) | rng.choice([0, 1, 0x7FFFFF, rng.getrandbits(23)])
    return rand_float(rng)


def operands(rng, func):
    if func in ("FMADD", "FMSUB", "FNMSUB", "FNMADD", "FADD", "FSUB", "FMUL"):
        return fma_operands(rng, func)
    if func in ("FCVT_SW", "FCVT_SWU", "FMV_WX"):
        return int_operand(rng), rng.getrandbits(32), rng.getrandbits(32)
    if func in ("FCVT_WS", "FCVT_WUS"):
        return ftoi_operand(rng), rng.getrandbits(32), rng.getrandbits(32)
    a = rand_float(rng)
    b = rand_float(rng)
    if rng.random() < 0.3:
        b = rng.choice([a, a ^ 0x80000000, near(a, rng)])
    return a, b, rng.getrandbits(32)


def directed(func):
    """Corner operand triples for one function."""
    out = []
    if func in ("FMADD", "FMSUB", "FNMSUB", "FNMADD"):
        for a in SPECIALS:
            for b in SPECIALS:
                for c in SPECIALS[::3]:
                    out.append((a, b, c))
    elif func in ("FADD", "FSUB", "FMUL", "FSGNJ", "FSGNJN", "FSGNJX", "FMIN", "FMAX",
                  "FEQ", "FLT", "FLE"):
        for a in SPECIALS:
            for b in SPECIALS:
                out.append((a, b, 0))
        # Halfway sums: 1 + 2^-24 and neighbours
        for a in (0x3F800000, 0x3F800001, 0xBF800000, 0x4B7FFFFF):
            for b in (0x33800000, 0x33800001, 0x337FFFFF, 0xB3800000, 0x34000000):
                out.append((a, b, 0))
        # Overflow and underflow boundaries
        for a in (0x7F7FFFFF, 0x7F7FFFFE, 0x00800000, 0x00800001, 0x007FFFFF):
            for b in (0x73800000, 0x73000000, 0x80000001, 0x3F000000, 0x3F7FFFFF, 0x3F800001):
                out.append((a, b, 0))
    elif func in ("FCVT_SW", "FCVT_SWU", "FMV_WX"):
        for a in INT_SPECIALS:
            out.append((a, 0, 0))
    else:
        for a in SPECIALS:
            out.append((a, 0, 0))
        for e in (126, 127, 149, 150, 157, 158, 159):
            for frac in (0, 1, 0x400000, 0x7FFFFF, 0x200000, 0x600000):
                for sign in (0, 0x80000000):
                    out.append((sign | (e << 23) | frac, 0, 0))
    return out


# Zeros against every kind of value, and fused operands whose product cancels the addend exactly
ZERO_PARTNERS = [
    0x00000000, 0x80000000, 0x3FC00000, 0xBFC00000, 0x00000001, 0x807FFFFF, 0x7F800000,
    0xFF800000, 0x7FC00000, 0x7FA00000, 0xFFC00001, 0x7F7FFFFF,
]
EXACT_CANCEL = [
    (0x3FC00000, 0x3FC00000, 0xC0100000), (0x3FC00000, 0xBFC00000, 0x40100000),
    (0xBFC00000, 0xBFC00000, 0x40100000), (0x00000003, 0x40000000, 0x80000006),
    (0x80000003, 0x40000000, 0x80000006), (0x7F7FFFFF, 0x3F800000, 0xFF7FFFFF),
    (0x7F7FFFFF, 0xBF800000, 0xFF7FFFFF), (0x00800000, 0x3F000000, 0x80400000),
    (0x5F000000, 0x5F000000, 0xFE800000), (0x1F800000, 0x1F800000, 0x80200000),
    (0x3F800000, 0x3F800000, 0xBF800000), (0x40490FDB, 0x3F800000, 0xC0490FDB),
]


def signed_zero_triples(func):
    if func in ("FADD", "FSUB"):
        out = [(a, b, 0) for a in (0, 0x80000000) for b in ZERO_PARTNERS]
        out += [(b, a, 0) for a, b, _ in out]
        # x - x and x + (-x)
        out += [(b, b, 0) for b in ZERO_PARTNERS] + [(b, b ^ 0x80000000, 0) for b in ZERO_PARTNERS]
        out += [(a, a, 0) for a, _, _ in EXACT_CANCEL] + [(c, c ^ 0x80000000, 0) for _, _, c in EXACT_CANCEL]
        return out
    out = [(a, b, c) for c in (0, 0x80000000) for a in (0, 0x80000000) for b in ZERO_PARTNERS]
    out += [(b, a, c) for a, b, c in out]
    if func != "FMUL":
        out += EXACT_CANCEL + [(a, b, c ^ 0x80000000) for a, b, c in EXACT_CANCEL]
        out += [(a ^ 0x80000000, b, c) for a, b, c in EXACT_CANCEL]
    return out


def aligned_runs(rng):
    """Fused operands with the addend at every alignment against the product, built from runs
    of ones and zeros so that carries and borrows cross the whole sum."""
    runs = [0x7FFFFF, 0x000000, 0x7FF800, 0x0007FF, 0x7C0FC0]
    out = []
    for shift in range(80):
        for _ in range(4):
            ea = rng.randint(100, 150)
            eb = rng.randint(120, 134)
            # The addend sits shift bits below the product's alignment origin.
            ec = ea + eb - 100 - shift
            a = (rng.getrandbits(1) << 31) | (ea << 23) | rng.choice(runs)
            b = (rng.getrandbits(1) << 31) | (eb << 23) | rng.choice(runs)
            c = (rng.getrandbits(1) << 31) | (ec << 23) | rng.choice(runs)
            out.append((a, b, c))
    return out


def rm_settings():
    """(uop.rm, frm) pairs: each static mode and each mode through frm."""
    return [(rm, 0) for rm in range(5)] + [(7, frm) for frm in range(5)]


def pick_mask(rng):
    pick = rng.random()
    if pick < 0.35:
        return 0xFFFFFFFF
    if pick < 0.65:
        return 1 << rng.randrange(WARP)
    if pick < 0.75:
        return rng.choice([0x0000FFFF, 0xFFFF0000, 0x80000001])
    return rng.getrandbits(32) | (1 << rng.randrange(WARP))



# PACKED FP16 AND BF16
class OracleError(Exception):
    pass


BF16_COMPARED = [0]


def packed_reference(fmt, op, rm, a, b, c, select):
    """FP16 from SoftFloat, which the rounding routine must match on the same vector. BF16 from
    the routine, which must match SoftFloat wherever its binary32 arithmetic is exact."""
    routine = pf.packed(fmt, op, rm, a, b, c, select)
    if fmt is pf.BF16:
        faults, compared = pr.packed_bf16_check(op, rm, a, b, c, select)
        BF16_COMPARED[0] += compared
        if faults:
            raise OracleError(faults[0])
        return routine
    softfloat = pr.packed_fp16(op, rm, a, b, c, select)
    if routine != softfloat:
        raise OracleError(f"{op}.h2 rm {rm}: {a:08x} {b:08x} {c:08x} gives {routine[0]:08x}/{routine[1]:02x} "
                          f"by the routine and {softfloat[0]:08x}/{softfloat[1]:02x} by softfloat")
    return softfloat


def element_specials(fmt):
    one = fmt.bias << fmt.frac_bits
    frac_mask = fmt.quiet_bit * 2 - 1
    plus = [0, fmt.inf, fmt.canonical_nan, fmt.canonical_nan | 1, fmt.inf | 1, fmt.inf | (fmt.quiet_bit >> 1),
            1, 2, frac_mask, frac_mask + 1, frac_mask + 2, fmt.max_finite, fmt.max_finite - 1, one, one + 1,
            one - 1, one - (1 << fmt.frac_bits), one + (1 << fmt.frac_bits)]
    return plus + [x | fmt.sign_bit for x in plus]


def rand_element(rng, fmt):
    pick = rng.random()
    sign = rng.getrandbits(1) * fmt.sign_bit
    if pick < 0.12:
        return rng.choice(element_specials(fmt))
    if pick < 0.40:
        field = rng.randint(1, fmt.exp_ones - 1)
    elif pick < 0.55:
        field = rng.randint(0, 3)
    elif pick < 0.65:
        field = rng.randint(fmt.exp_ones - 4, fmt.exp_ones - 1)
    else:
        field = rng.randint(fmt.bias - 6, fmt.bias + 6)
    frac = rng.getrandbits(fmt.frac_bits)
    if rng.random() < 0.15:
        frac = rng.choice([0, 1, fmt.quiet_bit * 2 - 1, fmt.quiet_bit])
    return sign | field << fmt.frac_bits | frac


def rand_binary32(rng, fmt):
    """A binary32 source of a narrowing conversion, mostly in or near the format's range."""
    pick = rng.random()
    if pick < 0.15:
        return rng.choice(SPECIALS)
    sign = rng.getrandbits(1) << 31
    if pick < 0.5:
        field = rng.randint(max(0, 127 + fmt.min_exp - fmt.precision - 2), 127 + fmt.min_exp + 1)
    elif pick < 0.7:
        field = rng.randint(127 + fmt.max_exp - 1, min(254, 127 + fmt.max_exp + 1))
    else:
        field = rng.randint(max(1, 127 + fmt.min_exp), min(254, 127 + fmt.max_exp))
    frac = rng.getrandbits(23)
    if rng.random() < 0.3:
        # halfway and near-halfway below the format's last place
        drop = 24 - fmt.precision
        frac = (frac & ~((1 << drop) - 1)) | rng.choice([1 << (drop - 1), (1 << (drop - 1)) - 1,
                                                           (1 << (drop - 1)) + 1, 0])
    return sign | field << 23 | frac


def packed_triple(rng, fmt, op):
    """Element operands (a, b, c) of one element."""
    a, b, c = rand_element(rng, fmt), rand_element(rng, fmt), rand_element(rng, fmt)
    mode = rng.random()
    if op in pf.FUSED and mode < 0.3:
        # addend within a few units of minus the product
        product, _ = pf.mul(fmt, a, b, pf.RNE)
        if not pf.is_nan(fmt, product):
            c = (product ^ fmt.sign_bit) + rng.randint(-3, 3)
            c = min(max(c & ~fmt.sign_bit, 0), fmt.max_finite) | (product ^ fmt.sign_bit) & fmt.sign_bit
    elif op in pf.FUSED and mode < 0.5:
        # exponents close together
        mid = rng.randint(2, fmt.exp_ones - 3)
        a = (a & ~(fmt.exp_ones << fmt.frac_bits)) | mid << fmt.frac_bits
        b = (b & ~(fmt.exp_ones << fmt.frac_bits)) | fmt.bias << fmt.frac_bits
        field = max(1, min(fmt.exp_ones - 1, mid + rng.randint(-fmt.precision - 2, fmt.precision + 2)))
        c = (c & ~(fmt.exp_ones << fmt.frac_bits)) | field << fmt.frac_bits
    elif op in ("fadd", "fsub") and mode < 0.4:
        b = (a ^ (fmt.sign_bit if op == "fadd" else 0)) + rng.randint(-3, 3)
        b &= (1 << fmt.width) - 1
    elif op in ("fmin", "fmax", "feq", "flt", "fle") and mode < 0.3:
        b = rng.choice([a, a ^ fmt.sign_bit, (a + 1) & ((1 << fmt.width) - 1)])
    return a, b, c


def smallest_normal_products(fmt):
    """(a, b) whose RNE product rounds up to the smallest normal: one not tiny after rounding
    (no UF) and one tiny after rounding (UF)."""
    found = {}
    one = fmt.bias << fmt.frac_bits
    smallest = 1 << fmt.frac_bits
    for a in range(one, one + 64):
        for b in range(smallest - 1, smallest // 2, -1):
            value, flags = pf.mul(fmt, a, b, pf.RNE)
            if value == smallest and flags & pf.NX:
                found.setdefault(bool(flags & pf.UF), (a, b))
        if len(found) == 2:
            return found[False], found[True]
    raise OracleError("no product rounding up to the smallest normal")


def directed_packed(fmt, op):
    """Corner element triples of one packed operation."""
    out = []
    specials = element_specials(fmt)
    neg = fmt.sign_bit
    one = fmt.bias << fmt.frac_bits
    five = (fmt.bias + 2) << fmt.frac_bits | (1 << (fmt.frac_bits - 2))
    quiet = fmt.canonical_nan
    signaling = fmt.inf | 1
    smallest = 1 << fmt.frac_bits
    if op in pf.FUSED:
        # signed zeros, cancellation, infinity x 0 + qNaN, infinities that cancel
        out += [(neg, five, neg), (0, five, neg), (neg, five, 0), (one, one, one), (one, one, one | neg),
                (one | neg, one, one), (five, one, five | neg), (fmt.inf, 0, quiet), (0, fmt.inf | neg, quiet),
                (fmt.inf, 0, signaling), (fmt.inf, one, fmt.inf | neg), (fmt.inf, one, fmt.inf),
                (signaling, one, one), (one, one, signaling), (quiet, 0, one)]
        no_uf, uf = smallest_normal_products(fmt)
        out += [(no_uf[0], no_uf[1], 0), (no_uf[0], no_uf[1] | neg, neg), (uf[0], uf[1], 0),
                (uf[0] | neg, uf[1], neg)]
        out += [(fmt.max_finite, fmt.max_finite, 0), (fmt.max_finite, one, fmt.max_finite),
                (fmt.max_finite | neg, one + 1, neg), (1, one >> 1 | 1, 0), (1, 1, 0), (1, 1, 1 | neg),
                (frac_all(fmt), one, 1), (1, one, neg | 1)]
        # product beyond the largest finite number brought back by the addend, product far below
        # the smallest subnormal
        half = (fmt.max_exp + 2) // 2
        big = (half + fmt.bias) << fmt.frac_bits
        out += [(big, big, neg | (2 * half - 1 + fmt.bias) << fmt.frac_bits), (big, big | neg, fmt.max_finite),
                (1, 1, one), (1, 1 | neg, one), (1, 1, neg | 1), (1, 1, 0), (1, 1 | neg, 0), (1, 1, 1)]
        for a in specials[::3]:
            for b in specials[::2]:
                out.append((a, b, specials[(a + b) % len(specials)]))
    elif op in ("fadd", "fsub", "fmul"):
        for a in specials:
            for b in specials:
                out.append((a, b, 0))
        no_uf, uf = smallest_normal_products(fmt)
        out += [(no_uf[0], no_uf[1], 0), (uf[0], uf[1], 0), (neg | uf[0], uf[1], 0), (neg, five, 0),
                (one, one | neg, 0), (one, one, 0), (smallest, smallest - 1, 0), (1, 1 | neg, 0),
                (fmt.max_finite, fmt.max_finite, 0), (fmt.max_finite, fmt.max_finite | neg, 0)]
    elif op in ("fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax", "feq", "flt", "fle"):
        for a in specials:
            for b in specials:
                out.append((a, b, 0))
        for a, b in ((0, neg), (neg, 0), (quiet, neg), (neg, quiet), (signaling, 0), (0, signaling),
                     (quiet, signaling), (signaling, quiet), (signaling, signaling | neg), (quiet, quiet | neg),
                     (quiet | 0x15, one), (signaling | 0x6, one | neg)):
            out.append((a, b, 0))
    return out


def packed_aligned_runs(rng, fmt):
    """Fused element operands with the addend at every alignment against the product, from runs of
    ones and zeros so that carries and borrows cross the whole sum."""
    mask = fmt.quiet_bit * 2 - 1
    runs = [mask, 0, mask & ~(mask >> 3), mask >> 3, 0x55 & mask]
    out = []
    for shift in range(-2 * fmt.precision - 6, 2 * fmt.precision + 6):
        for _ in range(4):
            ea = rng.randint(fmt.bias - 4, fmt.bias + 4)
            eb = rng.randint(fmt.bias - 2, fmt.bias + 2)
            ec = min(max(ea + eb - fmt.bias - shift, 1), fmt.exp_ones - 1)
            a = rng.getrandbits(1) * fmt.sign_bit | ea << fmt.frac_bits | rng.choice(runs)
            b = rng.getrandbits(1) * fmt.sign_bit | eb << fmt.frac_bits | rng.choice(runs)
            c = rng.getrandbits(1) * fmt.sign_bit | ec << fmt.frac_bits | rng.choice(runs)
            out.append((a, b, c))
    return out


def frac_all(fmt):
    return fmt.quiet_bit * 2 - 1


def directed_binary32(fmt):
    """Sources of the narrowing conversion: NaNs, overflow, rounding at the last place, subnormals."""
    out = list(SPECIALS)
    top = 127 + fmt.max_exp
    out += [(top << 23) | 0x7FFFFF, ((top + 1) << 23), (top << 23) | (((1 << (fmt.precision - 1)) - 1) << (24 - fmt.precision)) | (1 << (23 - fmt.precision))]
    low = 127 + fmt.min_exp
    for field in range(max(0, low - fmt.precision - 1), low + 1):
        for frac in (0, 1, 0x400000, 0x7FFFFF, 0x7F0000, 0x000100, 0x7FFF00):
            out.append(field << 23 | frac)
    out += [0x7FA00000, 0x7F800001, 0xFFC00005, 0x3F800001, 0x3F800000 | (1 << (23 - fmt.precision))]
    out += [x | 0x80000000 for x in out]
    return out


def packed_lanes(fmt, op, triples, rng):
    """Lanes (rs1, rs2, rd) from element triples, each triple in element 0 and again in element 1."""
    lanes = []
    for index, (a, b, c) in enumerate(triples):
        other = triples[(index + 1) % len(triples)] if index % 2 else packed_triple(rng, fmt, op)
        if index % 4 < 2:
            lanes.append((other[0] << 16 | a, other[1] << 16 | b, other[2] << 16 | c))
        else:
            lanes.append((a << 16 | other[0], b << 16 | other[1], c << 16 | other[2]))
    return lanes


def packed_operands(rng, fmt, op):
    if op == "fcvt.p.s":
        return rand_binary32(rng, fmt), rand_binary32(rng, fmt), rng.getrandbits(32)
    if op == "fcvt.s.p":
        return rand_element(rng, fmt) << 16 | rand_element(rng, fmt), rng.getrandbits(32), rng.getrandbits(32)
    low, high = packed_triple(rng, fmt, op), packed_triple(rng, fmt, op)
    return tuple(h << 16 | lo for lo, h in zip(low, high))


def packed_directed_lanes(rng, fmt, op):
    if op == "fcvt.p.s":
        sources = directed_binary32(fmt)
        return [(x, sources[(index * 7 + 3) % len(sources)], rng.getrandbits(32)) for index, x in enumerate(sources)]
    if op == "fcvt.s.p":
        elements = element_specials(fmt) + [1 << fmt.frac_bits | 5, 3, fmt.inf | 2]
        return [(x << 16 | elements[(index * 5 + 1) % len(elements)], 0, 0) for index, x in enumerate(elements)]
    return packed_lanes(fmt, op, directed_packed(fmt, op), rng)


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    faults = pr.check_softfloat_nans()
    if faults:
        sys.exit("oracle check failed: " + "; ".join(faults))
    rng = random.Random(SEED)
    warps = []
    counts = {}

    def emit(func, rm, frm, lanes, mask=None, source=None):
        mode = frm if rm == 7 else rm
        source = source or rng
        if mask is None:
            mask = pick_mask(rng)
        flags = 0
        rows = []
        for lane, (a, b, c) in enumerate(lanes):
            r, f = reference(func, mode, a, b, c)
            if mask >> lane & 1:
                flags |= f
            rows.append((a, b, c, r))
        rd = source.randrange(32)
        warps.append((FUNCS[func], rm, frm, mask, rd, int(func not in INT_RESULT),
                      source.getrandbits(1) | (rd != 0), source.randrange(8), flags, 0, rows))
        counts[func] = counts.get(func, 0) + bin(mask).count("1")

    def emit_packed(name, fmt, bf16, op, rm, frm, lanes):
        mode = frm if rm == 7 else rm
        mask = pick_mask(rng)
        select = rng.getrandbits(1)
        flags = 0
        rows = []
        for lane, (a, b, c) in enumerate(lanes):
            r, f = packed_reference(fmt, op, mode, a, b, c, select)
            if mask >> lane & 1:
                flags |= f
            rows.append((a, b, c, r))
        rd = rng.randrange(32)
        int_result = op in ("feq", "flt", "fle")
        warps.append((PACKED_FUNCS[op], rm, frm, mask, rd, int(not int_result),
                      rng.getrandbits(1) | (rd != 0), rng.randrange(8), flags, bf16 | select << 1, rows))
        key = f"{op}.{name}"
        counts[key] = counts.get(key, 0) + bin(mask).count("1")

    for func in FUNCS:
        vectors = directed(func)
        for start in range(0, len(vectors), WARP):
            chunk = vectors[start:start + WARP]
            chunk += [operands(rng, func) for _ in range(WARP - len(chunk))]
            for rm, frm in rm_settings():
                emit(func, rm, frm, chunk)
        per_setting = 40 if func in ARITH else 6
        for rm, frm in rm_settings():
            for _ in range(per_setting):
                emit(func, rm, frm, [operands(rng, func) for _ in range(WARP)])

    # Drawn after the rest, so the vectors above stay as they were
    vectors = aligned_runs(rng)
    for func in ("FMADD", "FNMSUB"):
        for start in range(0, len(vectors), WARP):
            for rm, frm in rm_settings():
                emit(func, rm, frm, vectors[start:start + WARP])

    # Packed vectors come last for the same reason
    try:
        for name, fmt, bf16 in FORMATS:
            for op in PACKED_FUNCS:
                vectors = packed_directed_lanes(rng, fmt, op)
                for start in range(0, len(vectors), WARP):
                    chunk = vectors[start:start + WARP]
                    chunk += [packed_operands(rng, fmt, op) for _ in range(WARP - len(chunk))]
                    for rm, frm in rm_settings():
                        emit_packed(name, fmt, bf16, op, rm, frm, chunk)
                per_setting = 12 if op in PACKED_ROUNDED else 3
                for rm, frm in rm_settings():
                    for _ in range(per_setting):
                        emit_packed(name, fmt, bf16, op, rm, frm,
                                    [packed_operands(rng, fmt, op) for _ in range(WARP)])
        for name, fmt, bf16 in FORMATS:
            triples = packed_aligned_runs(rng, fmt)
            for op in ("fmadd", "fnmsub"):
                vectors = packed_lanes(fmt, op, triples, rng)
                for start in range(0, len(vectors), WARP):
                    chunk = vectors[start:start + WARP]
                    chunk += [packed_operands(rng, fmt, op) for _ in range(WARP - len(chunk))]
                    for rm, frm in rm_settings():
                        emit_packed(name, fmt, bf16, op, rm, frm, chunk)
    except OracleError as error:
        sys.exit(f"oracle check failed: {error}")

    rng.shuffle(warps)

    # Signed zeros run last with every lane active, so that no case hides behind a lane mask
    zero_rng = random.Random(SEED + 1)
    for func in ("FMUL", "FADD", "FSUB", "FMADD", "FMSUB", "FNMADD", "FNMSUB"):
        vectors = signed_zero_triples(func)
        vectors += vectors[:-len(vectors) % WARP]
        for start in range(0, len(vectors), WARP):
            for rm, frm in rm_settings():
                emit(func, rm, frm, vectors[start:start + WARP], 0xFFFFFFFF, zero_rng)
    with open(outdir / "fma_vectors.hex", "w") as out:
        out.write(f"{len(warps):x}\n")
        for func, rm, frm, mask, rd, rd_fp, rd_we, warp, flags, imm, rows in warps:
            out.write(f"{func:x} {rm:x} {frm:x} {mask:08x} {rd:x} {rd_fp:x} {rd_we:x} {warp:x} {flags:02x} {imm:x}\n")
            for a, b, c, r in rows:
                out.write(f"{a:08x} {b:08x} {c:08x} {r:08x}\n")
    total = sum(counts.values())
    packed = sum(count for key, count in counts.items() if "." in key)
    print(f"fma vectors: {len(warps)} warps, {total} active lanes, {packed} of them packed; "
          f"{BF16_COMPARED[0]} BF16 elements also matched SoftFloat through binary32")


if __name__ == "__main__":
    main()
