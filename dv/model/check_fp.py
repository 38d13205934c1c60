#!/usr/bin/env python3
import argparse
import random
import subprocess
import sys
from pathlib import Path

import softfloatpy as sf

import packed_fp as pf
import packed_ref as pr

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "unit" / "mma"))
import gen as mma_gen  # noqa: E402
import mma_oracle as mo  # noqa: E402

MODES = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]

# SoftFloat flag bits to RISC-V fflags bits
FLAG_MAP = {
    sf.ExceptionFlag.INEXACT: 1,
    sf.ExceptionFlag.UNDERFLOW: 2,
    sf.ExceptionFlag.OVERFLOW: 4,
    sf.ExceptionFlag.INFINITE: 8,
    sf.ExceptionFlag.INVALID: 16,
}

SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7FA00000,
    0x7F800001, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000, 0x80800000,
    0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x3F800001, 0x3F7FFFFF, 0x40000000,
    0x4B000000, 0x4AFFFFFF, 0x4F000000, 0xCF000000, 0x4F7FFFFF, 0x4F800000, 0x3F000000,
    0xBF000000, 0x3FC00000, 0xBFC00000, 0x40200000, 0x34000000, 0x33800000, 0x0C000000,
]


def to_f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def flags_now():
    raw = int(sf.get_exception_flags())
    out = 0
    for flag, bit in FLAG_MAP.items():
        if raw & int(flag):
            out |= bit
    return out


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def is_snan(bits):
    return is_nan(bits) and not bits & 0x400000


def ref_minmax(op, a, b):
    flags = 16 if (is_snan(a) or is_snan(b)) else 0
    if is_nan(a) and is_nan(b):
        return 0x7FC00000, flags
    if is_nan(a):
        return b, flags
    if is_nan(b):
        return a, flags
    if (a | b) & 0x7FFFFFFF == 0:
        if op == "min":
            return (a if a & 0x80000000 else b), flags
        return (b if a & 0x80000000 else a), flags
    a_less = sf.f32_lt_quiet(to_f32(a), to_f32(b))
    if op == "min":
        return (a if a_less else b), flags
    return (b if a_less else a), flags


def ref_class(a):
    sign = a >> 31
    field = (a >> 23) & 0xFF
    frac = a & 0x7FFFFF
    if field == 0xFF and frac:
        return 1 << 8 if not frac & 0x400000 else 1 << 9
    if field == 0xFF:
        return 1 << 0 if sign else 1 << 7
    if field == 0 and frac == 0:
        return 1 << 3 if sign else 1 << 4
    if field == 0:
        return 1 << 2 if sign else 1 << 5
    return 1 << 1 if sign else 1 << 6


def reference(op, rm, a, b, c):
    mode = MODES[rm]
    sf.set_rounding_mode(mode)
    sf.set_exception_flags(0)
    fa, fb, fc = to_f32(a), to_f32(b), to_f32(c)
    if op == "add":
        return bits_of(sf.f32_add(fa, fb)), flags_now()
    if op == "sub":
        return bits_of(sf.f32_sub(fa, fb)), flags_now()
    if op == "mul":
        return bits_of(sf.f32_mul(fa, fb)), flags_now()
    if op == "div":
        return bits_of(sf.f32_div(fa, fb)), flags_now()
    if op == "sqrt":
        return bits_of(sf.f32_sqrt(fa)), flags_now()
    if op in ("fmadd", "fmsub", "fnmsub", "fnmadd"):
        if op in ("fnmsub", "fnmadd"):
            fa = to_f32(a ^ 0x80000000)
        if op in ("fmsub", "fnmadd"):
            fc = to_f32(c ^ 0x80000000)
        return bits_of(sf.f32_mul_add(fa, fb, fc)), flags_now()
    if op == "f2i":
        return sf.f32_to_i32(fa, mode, True).to_int() & 0xFFFFFFFF, flags_now()
    if op == "f2u":
        return sf.f32_to_ui32(fa, mode, True).to_int() & 0xFFFFFFFF, flags_now()
    if op == "i2f":
        signed = a - (1 << 32) if a & 0x80000000 else a
        return bits_of(sf.i32_to_f32(sf.Int32.from_int(signed))), flags_now()
    if op == "u2f":
        return bits_of(sf.ui32_to_f32(sf.UInt32.from_int(a))), flags_now()
    if op == "eq":
        return int(sf.f32_eq(fa, fb)), flags_now()
    if op == "lt":
        return int(sf.f32_lt(fa, fb)), flags_now()
    if op == "le":
        return int(sf.f32_le(fa, fb)), flags_now()
    if op in ("min", "max"):
        return ref_minmax(op, a, b)
    if op == "class":
        return ref_class(a), 0
    raise ValueError(op)


def operand(rng):
    pick = rng.random()
    if pick < 0.2:
        return rng.choice(SPECIALS)
    if pick < 0.5:
        return rng.getrandbits(32)
    if pick < 0.7:
        # values near 1.0 and near the subnormal boundary
        field = rng.choice([126, 127, 128, 1, 2, 0, 24, 25, 150, 151, 253, 254])
        return (rng.getrandbits(1) << 31) | (field << 23) | rng.getrandbits(23)
    field = rng.randint(100, 154)
    return (rng.getrandbits(1) << 31) | (field << 23) | rng.getrandbits(23)


def vectors(rng, count):
    ops2 = ["add", "sub", "mul", "div", "eq", "lt", "le", "min", "max"]
    ops1 = ["sqrt", "f2i", "f2u", "i2f", "u2f", "class"]
    ops3 = ["fmadd", "fmsub", "fnmsub", "fnmadd"]
    out = []
    for rm in range(5):
        for op in ops1 + ops2 + ops3:
            for _ in range(count):
                a, b, c = operand(rng), operand(rng), operand(rng)
                if op in ops3 and rng.random() < 0.4:
                    # addend close to minus the product, to exercise cancellation
                    sf.set_rounding_mode(MODES[0])
                    product = bits_of(sf.f32_mul(to_f32(a), to_f32(b)))
                    c = (product ^ 0x80000000) + rng.randint(-3, 3)
                    c &= 0xFFFFFFFF
                if op in ("add", "sub") and rng.random() < 0.4:
                    b = (a ^ (0x80000000 if op == "add" else 0)) + rng.randint(-40, 40)
                    b &= 0xFFFFFFFF
                if op in ("i2f", "u2f") and rng.random() < 0.5:
                    a = rng.getrandbits(rng.randint(1, 32))
                out.append((op, rm, a, b, c))
    return out


# PACKED
PACKED_OPS = {"fadd": "fadd", "fsub": "fsub", "fmul": "fmul", "fsgnj": "fsgnj", "fsgnjn": "fsgnjn",
              "fsgnjx": "fsgnjx", "fmin": "fmin", "fmax": "fmax", "narrow": "fcvt.p.s", "widen": "fcvt.s.p",
              "fle": "fle", "flt": "flt", "feq": "feq", "fmadd": "fmadd", "fmsub": "fmsub",
              "fnmsub": "fnmsub", "fnmadd": "fnmadd"}


def element(rng, fmt):
    pick = rng.random()
    frac_mask = fmt.quiet_bit * 2 - 1
    sign = rng.getrandbits(1) * fmt.sign_bit
    if pick < 0.2:
        return sign | rng.choice([0, fmt.inf, fmt.canonical_nan, fmt.inf | 1, 1, frac_mask, frac_mask + 1,
                                  fmt.max_finite, fmt.bias << fmt.frac_bits])
    if pick < 0.45:
        return rng.getrandbits(fmt.width)
    field = rng.choice([0, 1, 2, fmt.exp_ones - 1, rng.randint(1, fmt.exp_ones - 1),
                        rng.randint(fmt.bias - 3, fmt.bias + 3)])
    return sign | field << fmt.frac_bits | rng.getrandbits(fmt.frac_bits)


def packed_vectors(rng, count):
    out = []
    for name, fmt in (("h2", pf.FP16), ("bf2", pf.BF16)):
        for rm in range(5):
            for op in PACKED_OPS:
                for _ in range(count):
                    a = element(rng, fmt) | element(rng, fmt) << 16
                    b = element(rng, fmt) | element(rng, fmt) << 16
                    c = element(rng, fmt) | element(rng, fmt) << 16
                    if op == "narrow":
                        a, b = operand(rng), operand(rng)
                    elif op == "widen":
                        c = rng.getrandbits(1)
                    elif op in pf.FUSED and rng.random() < 0.4:
                        # addend close to minus the product
                        low, _ = pf.mul(fmt, a & 0xFFFF, b & 0xFFFF, 0)
                        if not pf.is_nan(fmt, low):
                            c = (c & 0xFFFF0000) | ((low ^ fmt.sign_bit) + rng.randint(-2, 2)) & 0xFFFF
                    out.append((f"{name}.{op}", rm, a, b, c))
    return out


def packed_reference(name, rm, a, b, c):
    """FP16 from SoftFloat, which the routine must match on the same vector. BF16 from the routine,
    which must match SoftFloat wherever its binary32 arithmetic is exact."""
    form, op = name.split(".", 1)
    fmt = pf.FP16 if form == "h2" else pf.BF16
    routine = pf.packed(fmt, PACKED_OPS[op], rm, a, b, c, c & 1)
    if form == "bf2":
        faults, _ = pr.packed_bf16_check(PACKED_OPS[op], rm, a, b, c, c & 1)
        return routine, (faults[0] if faults else None)
    softfloat = pr.packed_fp16(PACKED_OPS[op], rm, a, b, c, c & 1)
    if routine == softfloat:
        return softfloat, None
    return softfloat, f"routine {routine[0]:08x}/{routine[1]:02x} softfloat {softfloat[0]:08x}/{softfloat[1]:02x}"


def mma_vectors(rng, tiles):
    """Dot products of the matrix instruction: the directed cases of its testbench in every mode,
    and every output of random tiles."""
    out = []
    for fmt, name in ((mo.FP16, "h2"), (mo.BF16, "bf2")):
        for _, a_row, b_column, c in mma_gen.directed(fmt):
            a_row = list(a_row) + [0] * (8 - len(a_row))
            b_column = list(b_column) + [0] * (8 - len(b_column))
            for rm in range(5):
                out.append((name, fmt, rm, a_row, b_column, c))
        for _ in range(tiles):
            a_words, b_words, c_words = mma_gen.random_tile(fmt, rng, rng.choice(mma_gen.STYLES))
            rm = rng.randrange(5)
            for thread in range(32):
                row, column = thread // 8 + 4 * rng.getrandbits(1), thread % 8
                out.append((name, fmt, rm, [mo.a_element(a_words, row, k) for k in range(8)],
                            [mo.b_element(b_words, k, column) for k in range(8)], c_words[thread]))
    return out


def mma_line(name, rm, a_row, b_column, c):
    words = [a_row[k] | a_row[k + 1] << 16 for k in range(0, 8, 2)]
    words += [b_column[k] | b_column[k + 1] << 16 for k in range(0, 8, 2)]
    return f"mma.{name} {rm:x} " + " ".join(f"{w:08x}" for w in words) + f" {c:08x}\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True, help="path of the sct_fp_vectors program")
    parser.add_argument("--count", type=int, default=3000, help="vectors per operation and mode")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--packed-count", type=int, default=1000,
                        help="packed vectors per operation, format and mode")
    parser.add_argument("--mma-tiles", type=int, default=150, help="random matrix tiles per format")
    args = parser.parse_args()

    faults = pr.check_softfloat_nans()
    for fault in faults:
        print(fault)
    if faults:
        print("TEST FAILED")
        return 1
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    cases = vectors(rng, args.count)
    scalar = len(cases)
    cases += packed_vectors(rng, args.packed_count)
    text = "".join(f"{op} {rm:x} {a:08x} {b:08x} {c:08x}\n" for op, rm, a, b, c in cases)
    dots = mma_vectors(rng, args.mma_tiles)
    text += "".join(mma_line(name, rm, a, b, c) for name, _, rm, a, b, c in dots)
    run = subprocess.run([args.model], input=text, capture_output=True, text=True, check=True)
    lines = run.stdout.split("\n")
    failures = 0
    for index, (op, rm, a, b, c) in enumerate(cases):
        got_value, got_flags = (int(x, 16) for x in lines[index].split())
        if index < scalar:
            want_value, want_flags = reference(op, rm, a, b, c)
        else:
            (want_value, want_flags), fault = packed_reference(op, rm, a, b, c)
            if fault is not None:
                failures += 1
                print(f"ROUTINE {op} rm={rm} a={a:08x} b={b:08x} c={c:08x}: {fault}")
        if (got_value, got_flags) != (want_value, want_flags):
            failures += 1
            if failures <= 20:
                print(f"MISMATCH {op} rm={rm} a={a:08x} b={b:08x} c={c:08x}: "
                      f"model {got_value:08x}/{got_flags:02x} reference {want_value:08x}/{want_flags:02x}")
    for index, (name, fmt, rm, a_row, b_column, c) in enumerate(dots):
        got_value, got_flags = (int(x, 16) for x in lines[len(cases) + index].split())
        want = mo.dot(fmt, a_row, b_column, c, rm)
        if (got_value, got_flags) != (want.bits, want.flags):
            failures += 1
            if failures <= 20:
                print(f"MISMATCH mma.{name} rm={rm} A {' '.join(f'{x:04x}' for x in a_row)} "
                      f"B {' '.join(f'{x:04x}' for x in b_column)} C {c:08x}: "
                      f"model {got_value:08x}/{got_flags:02x} reference {want.bits:08x}/{want.flags:02x}")
    print(f"fp cross-check: {scalar} binary32, {len(cases) - scalar} packed and {len(dots)} matrix vectors, "
          f"{failures} mismatches")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
