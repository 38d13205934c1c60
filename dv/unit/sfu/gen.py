#!/usr/bin/env python3
import random
import sys
from pathlib import Path

import numpy as np
import softfloatpy as sf

SEED = 1
WARP = 32
CANONICAL_NAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000

FUNCS = {"FDIV": 0, "FSQRT": 1, "RCP": 2, "RSQ": 3, "EXP2": 4, "LOG2": 5, "SIN": 6, "COS": 7}
ULPS = {"RCP": 1, "RSQ": 1, "EXP2": 2, "LOG2": 2}
SINE_BOUND = 2.0 ** -22

ROUNDING = {
    0: sf.RoundingMode.NEAR_EVEN,
    1: sf.RoundingMode.MIN_MAG,
    2: sf.RoundingMode.MIN,
    3: sf.RoundingMode.MAX,
    4: sf.RoundingMode.NEAR_MAX_MAG,
}
FLAG_BITS = [
    (sf.ExceptionFlag.INVALID, 0x10),
    (sf.ExceptionFlag.INFINITE, 0x08),
    (sf.ExceptionFlag.OVERFLOW, 0x04),
    (sf.ExceptionFlag.UNDERFLOW, 0x02),
    (sf.ExceptionFlag.INEXACT, 0x01),
]
SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000, 0xFFC00001,
    0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000,
    0xBF800000, 0x40000000, 0x3F7FFFFF, 0x3F800001, 0x00400000, 0x7E800000, 0x01000000,
]


def bits_to_f32(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def f32_to_bits(v):
    return int.from_bytes(v.to_bytes(), "big")


def is_nan(x):
    return (x & 0x7F800000) == 0x7F800000 and (x & 0x007FFFFF) != 0


def as_float(x):
    return float(np.array([x], dtype=np.uint32).view(np.float32)[0])


def to_bits(value):
    """Float64 rounded to binary32 (nearest even), as bits."""
    with np.errstate(over="ignore"):
        return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def ordered(x):
    return -(x & 0x7FFFFFFF) if x >> 31 else x


def unordered(k):
    return (0x80000000 | -k) if k < 0 else k


def exact_reference(func, rm, a, b):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    if func == "FDIV":
        r = f32_to_bits(sf.f32_div(bits_to_f32(a), bits_to_f32(b)))
    else:
        r = f32_to_bits(sf.f32_sqrt(bits_to_f32(a)))
    raw = sf.get_exception_flags()
    flags = 0
    for flag, bit in FLAG_BITS:
        if raw & int(flag):
            flags |= bit
    return (CANONICAL_NAN if is_nan(r) else r), flags


def special_result(func, x):
    """Exact result for the special inputs of the specification, else None."""
    sign = x >> 31
    mag = x & 0x7FFFFFFF
    if is_nan(x):
        return CANONICAL_NAN
    zero = mag == 0
    inf = mag == 0x7F800000
    if func == "RCP":
        if zero:
            return POS_INF | (sign << 31)
        if inf:
            return sign << 31
    elif func == "RSQ":
        if zero:
            return POS_INF | (sign << 31)
        if sign:
            return CANONICAL_NAN
        if inf:
            return 0
    elif func == "EXP2":
        if inf:
            return 0 if sign else POS_INF
    elif func == "LOG2":
        if zero:
            return NEG_INF
        if sign:
            return CANONICAL_NAN
        if inf:
            return POS_INF
    elif func in ("SIN", "COS"):
        if inf:
            return CANONICAL_NAN
    return None


# Error measure of the approximate functions. From a float64 NumPy reference r:
#   - rcp and rsqrt accept every y with |ord(y) - ord(f32(r))| <= 1, exp2 and
#     log2 accept <= 2, where f32 rounds to nearest even and ord maps binary32
#     values onto the integers in order, so one step of ord is one ulp and
#     ord(+0) = ord(-0);
#   - sin and cos on [-pi, pi] accept every y with |y - r| <= 2^-22, and
#     outside that range only |y| <= 1.
# Special inputs listed in the specification expect their exact bit pattern.
def approx_range(func, x):
    """(mode, lo, hi): mode 0 wants lo exactly, mode 1 any value from lo to hi in order."""
    special = special_result(func, x)
    if special is not None:
        return 0, special, special
    v = np.float64(as_float(x))
    with np.errstate(all="ignore"):
        if func == "RCP":
            r = 1.0 / v
        elif func == "RSQ":
            r = 1.0 / np.sqrt(v)
        elif func == "EXP2":
            r = np.exp2(v)
        elif func == "LOG2":
            r = np.log2(v)
        elif func == "SIN":
            r = np.sin(v)
        else:
            r = np.cos(v)
    if func in ULPS:
        centre = ordered(to_bits(r))
        n = ULPS[func]
        lo, hi = centre - n, centre + n
        # Never accept a value past the largest finite one when r itself is finite
        return 1, unordered(max(lo, -0x7F800000)), unordered(min(hi, 0x7F800000))
    if abs(v) > np.pi:
        return 1, 0xBF800000, 0x3F800000
    lo = to_bits_down(r - SINE_BOUND)
    hi = to_bits_up(r + SINE_BOUND)
    return 1, lo, hi


def to_bits_down(value):
    bits = to_bits(value)
    if as_float(bits) > value:
        bits = unordered(ordered(bits) - 1)
    return bits


def to_bits_up(value):
    bits = to_bits(value)
    if as_float(bits) < value:
        bits = unordered(ordered(bits) + 1)
    return bits


# OPERANDS
def rand_float(rng, lo_exp=0, hi_exp=254):
    pick = rng.random()
    if pick < 0.08:
        return rng.choice(SPECIALS)
    sign = rng.getrandbits(1) << 31
    exp = rng.randint(lo_exp, hi_exp)
    frac = rng.getrandbits(23)
    if rng.random() < 0.1:
        frac = rng.choice([0, 0x7FFFFF, 1, 0x400000])
    return sign | (exp << 23) | frac


def operand(rng, func):
    pick = rng.random()
    if func == "FDIV":
        if pick < 0.2:
            a = rand_float(rng, 0, 30)
            b = rand_float(rng, 200, 254)
        elif pick < 0.35:
            a = rand_float(rng, 220, 254)
            b = rand_float(rng, 0, 40)
        elif pick < 0.5:
            a = rand_float(rng, 100, 154)
            b = a ^ rng.choice([0, 1, 0x80000000, 0x7FFFFF, 0x00800000])
        else:
            a = rand_float(rng)
            b = rand_float(rng)
        return a, b
    if func == "FSQRT":
        if pick < 0.7:
            return rand_float(rng) & 0x7FFFFFFF, 0
        return rand_float(rng), 0
    if func == "RCP":
        return rand_float(rng), 0
    if func == "RSQ":
        return (rand_float(rng) & 0x7FFFFFFF) if pick < 0.85 else rand_float(rng), 0
    if func == "LOG2":
        if pick < 0.3:
            # Close to 1, where the result is small and needs relative accuracy
            return rng.choice([0x3F800000 + rng.randint(-4000, 4000),
                               0x3F800000 + rng.randint(-(1 << 20), 1 << 20)]), 0
        return (rand_float(rng) & 0x7FFFFFFF) if pick < 0.9 else rand_float(rng), 0
    if func == "EXP2":
        if pick < 0.6:
            return to_bits(rng.uniform(-152.0, 130.0)), 0
        if pick < 0.7:
            return to_bits(float(rng.randint(-150, 128)) + rng.choice([0.0, 0.5, -0.25])), 0
        return rand_float(rng, 60, 140), 0
    # SIN and COS
    if pick < 0.7:
        return to_bits(rng.uniform(-np.pi, np.pi)), 0
    if pick < 0.8:
        return to_bits(rng.choice([np.pi, -np.pi, np.pi / 2, -np.pi / 2, np.pi / 4, 0.0]) *
                       (1.0 + rng.uniform(-1e-6, 1e-6))), 0
    if pick < 0.9:
        return rand_float(rng, 100, 128), 0
    return rand_float(rng, 100, 160), 0


def directed(func):
    if func == "FDIV":
        return [(a, b) for a in SPECIALS for b in SPECIALS]
    return [(a, 0) for a in SPECIALS]


def rm_settings():
    return [(rm, 0) for rm in range(5)] + [(7, frm) for frm in range(5)]


def pick_mask(rng):
    pick = rng.random()
    if pick < 0.4:
        return 0xFFFFFFFF
    if pick < 0.6:
        return 1 << rng.randrange(WARP)
    if pick < 0.7:
        return rng.choice([0x0000FFFF, 0xFFFF0000, 0x0000000F, 0xF0000000, 0x00F00F00])
    return rng.getrandbits(32) | (1 << rng.randrange(WARP))


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    warps = []
    counts = {}

    def emit(func, rm, frm, lanes):
        mode_rm = frm if rm == 7 else rm
        mask = pick_mask(rng)
        flags = 0
        rows = []
        for lane, (a, b) in enumerate(lanes):
            if func in ("FDIV", "FSQRT"):
                r, f = exact_reference(func, mode_rm, a, b)
                rows.append((a, b, 0, r, r))
                if mask >> lane & 1:
                    flags |= f
            else:
                rows.append((a, b) + approx_range(func, a))
        rd = rng.randrange(32)
        warps.append((FUNCS[func], rm, frm, mask, rd, rng.getrandbits(1) | (rd != 0),
                      rng.randrange(8), flags, rows))
        counts[func] = counts.get(func, 0) + bin(mask).count("1")

    for func in FUNCS:
        settings = rm_settings() if func in ("FDIV", "FSQRT") else [(0, 0), (7, 3)]
        vectors = directed(func)
        for start in range(0, len(vectors), WARP):
            chunk = vectors[start:start + WARP]
            chunk += [operand(rng, func) for _ in range(WARP - len(chunk))]
            for rm, frm in settings:
                emit(func, rm, frm, chunk)
        per_setting = 24 if func in ("FDIV", "FSQRT") else 120
        for rm, frm in settings:
            for _ in range(per_setting):
                emit(func, rm, frm, [operand(rng, func) for _ in range(WARP)])

    rng.shuffle(warps)
    with open(outdir / "sfu_vectors.hex", "w") as out:
        out.write(f"{len(warps):x}\n")
        for func, rm, frm, mask, rd, rd_we, warp, flags, rows in warps:
            out.write(f"{func:x} {rm:x} {frm:x} {mask:08x} {rd:x} {rd_we:x} {warp:x} {flags:02x}\n")
            for a, b, mode, lo, hi in rows:
                out.write(f"{a:08x} {b:08x} {mode:x} {lo:08x} {hi:08x}\n")
    print("sfu vectors: " + ", ".join(f"{k} {v}" for k, v in counts.items()) +
          f" active lanes in {len(warps)} warps")


if __name__ == "__main__":
    main()
