#!/usr/bin/env python3
import random
import struct
import sys
from pathlib import Path

import softfloatpy as sf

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


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    warps = []
    counts = {}

    def emit(func, rm, frm, lanes):
        mode = frm if rm == 7 else rm
        mask = pick_mask(rng)
        flags = 0
        rows = []
        for lane, (a, b, c) in enumerate(lanes):
            r, f = reference(func, mode, a, b, c)
            if mask >> lane & 1:
                flags |= f
            rows.append((a, b, c, r))
        rd = rng.randrange(32)
        warps.append((FUNCS[func], rm, frm, mask, rd, int(func not in INT_RESULT),
                      rng.getrandbits(1) | (rd != 0), rng.randrange(8), flags, rows))
        counts[func] = counts.get(func, 0) + bin(mask).count("1")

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

    rng.shuffle(warps)
    with open(outdir / "fma_vectors.hex", "w") as out:
        out.write(f"{len(warps):x}\n")
        for func, rm, frm, mask, rd, rd_fp, rd_we, warp, flags, rows in warps:
            out.write(f"{func:x} {rm:x} {frm:x} {mask:08x} {rd:x} {rd_fp:x} {rd_we:x} {warp:x} {flags:02x}\n")
            for a, b, c, r in rows:
                out.write(f"{a:08x} {b:08x} {c:08x} {r:08x}\n")
    total = sum(counts.values())
    print(f"fma vectors: {len(warps)} warps, {total} active lanes")


if __name__ == "__main__":
    main()
