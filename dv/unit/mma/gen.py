#!/usr/bin/env python3
import random
import sys
from pathlib import Path

sys.dont_write_bytecode = True
import mma_check as mc  # noqa: E402
import mma_oracle as mo  # noqa: E402

SEED = 1
WARP = 32
ALL_LANES = 0xFFFFFFFF
FORMATS = [(mo.FP16, 0), (mo.BF16, 1)]

# Cover tags of an instruction, in the order of the testbench's tag bits
TAGS = ["fp16", "bf16", "rne", "rtz", "rdn", "rup", "rmm", "dynamic", "dropped", "cancelled",
        "overflow", "subnormal", "underflow", "qnan", "snan", "inf_zero", "inf_cancel", "inf_result",
        "all_zero", "trap", "half_hi"]
TAG = {name: 1 << index for index, name in enumerate(TAGS)}


# ELEMENTS
def bias(fmt):
    return (1 << (fmt.exp_bits - 1)) - 1


def element(fmt, sign, exponent, fraction=0):
    """A normal element 2^exponent x (1 + fraction / 2^frac_bits)."""
    field = exponent + bias(fmt)
    assert 0 < field < (1 << fmt.exp_bits) - 1, (fmt.name, exponent)
    return sign << (fmt.exp_bits + fmt.frac_bits) | field << fmt.frac_bits | fraction


def special(fmt, name, sign=0):
    frac = fmt.frac_bits
    top = (1 << fmt.exp_bits) - 1
    code = {
        "zero": 0,
        "inf": top << frac,
        "qnan": top << frac | 1 << (frac - 1),
        "snan": top << frac | 1,
        "max": (top - 1) << frac | ((1 << frac) - 1),
        "min_normal": 1 << frac,
        "min_sub": 1,
        "max_sub": (1 << frac) - 1,
    }[name]
    return sign << (fmt.exp_bits + frac) | code


def f32(sign, exponent, fraction=0):
    return sign << 31 | (exponent + 127) << 23 | fraction


def one(fmt, sign=0):
    return element(fmt, sign, 0)


# DIRECTED DOT PRODUCTS: (name, A row, B column, C), unlisted products are +0 x +0
def directed(fmt):
    o = lambda sign=0: one(fmt, sign)  # noqa: E731
    e = lambda exponent, sign=0, fraction=0: element(fmt, sign, exponent, fraction)  # noqa: E731
    s = lambda name, sign=0: special(fmt, name, sign)  # noqa: E731
    bf = fmt == mo.BF16
    cases = [
        # truncation against exact rounding
        ("tie_cut", [o()], [o()], f32(0, -24, 1 << 17)),
        ("tie_cut_neg", [o(1)], [o()], f32(1, -24, 1 << 17)),
        ("grid_kept", [o()], [o()], f32(0, -26)),
        ("grid_dropped", [o()], [o()], f32(0, -27)),
        ("grid_partial", [o()], [o()], f32(0, -26, 1 << 22)),
        ("product_cut", [o(), s("min_sub")], [o(), s("min_sub")], 0),
        ("subnormal_exponent", [s("min_sub")], [e(20) if bf else o()], 0x00010000 if bf else f32(0, -41)),
        ("subnormal_exponent_kept", [s("min_sub")], [e(20) if bf else o()], 0x00020000 if bf else f32(0, -40)),
        ("negative_cut", [o()], [o()], f32(1, -24, 1 << 17)),
        ("negative_cut_large", [e(3, 1)], [e(2)], f32(0, -19, 0x7FFFFF)),
        # cancellation and zero signs
        ("cancel", [o()], [o()], f32(1, 0)),
        ("cancel_products", [o(), o()], [o(), o(1)], 0),
        ("cancel_products_negzero", [o(), o()], [o(), o(1)], 0x80000000),
        ("cancel_dropped", [o(), s("min_normal")], [o(), s("min_normal")], f32(1, 0)),
        ("zeros_mixed", [o(1) & ~0x7FFF, 0], [o(), o()], 0x80000000),
        ("zeros_all_negative", [s("zero", 1)] * 8, [o()] * 8, 0x80000000),
        ("zeros_negative_c_only", [], [], 0x80000000),
        ("zeros_positive_c", [s("zero", 1)] * 8, [o()] * 8, 0),
        ("zeros_negative_times_negative", [s("zero", 1)] * 8, [o(1)] * 8, 0x80000000),
        ("zeros_subnormal_factor", [s("max_sub", 1)] * 8, [s("zero")] * 8, 0x80000000),
        ("all_zero", [], [], 0),
        # C alone, subnormal C
        ("c_alone", [], [], f32(0, 5, 0x123456)),
        ("c_subnormal", [], [], 0x00000001),
        ("c_subnormal_neg", [], [], 0x80400001),
        ("c_subnormal_cut", [s("min_sub")], [s("min_sub")], 0x00000003),
        # rounding ties in every mode
        ("tie_odd", [e(1)], [o()], f32(0, -22, 1 << 22)),
        ("tie_negative", [e(1, 1)], [o()], f32(1, -22, 1 << 22)),
        ("above_tie", [o()], [o()], f32(0, -24, 1 << 20)),
        # rounding that carries into the next binade
        ("carry_tie", [e(-12)], [e(-12)], 0x3FFFFFFF),
        ("carry_quarter", [e(-12)], [e(-13)], 0x3FFFFFFF),
        ("carry_negative", [e(-12, 1)], [e(-12)], 0xBFFFFFFF),
        ("carry_sum", [e(-13)] * 4, [e(-13)] * 4, 0x3F7FFFFF),
        ("eight_products", [e(k % 3, k % 2, k) for k in range(8)], [e(-k % 4, 0, 3 * k) for k in range(8)],
         f32(1, -3, 0x2AAAAA)),
        # infinities and NaNs
        ("qnan_a", [s("qnan")], [o()], f32(0, 0)),
        ("qnan_b", [o()], [s("qnan", 1)], f32(0, 0)),
        ("qnan_c", [o()], [o()], 0x7FC00000),
        ("qnan_c_payload", [o()], [o()], 0xFFC12345),
        ("snan_a", [s("snan")], [o()], 0),
        ("snan_b", [o()], [s("snan", 1)], 0),
        ("snan_c", [o()], [o()], 0x7F800001),
        ("snan_times_zero", [s("snan")], [0], 0),
        ("inf_times_zero", [s("inf")], [0], 0),
        ("zero_times_inf", [0, o()], [s("inf", 1), o()], f32(0, 0)),
        ("inf_times_zero_qnan", [s("inf"), s("qnan")], [0, o()], 0),
        ("inf_times_zero_qnan_c", [s("inf")], [0], 0x7FC00000),
        ("inf_cancel_products", [s("inf"), s("inf")], [o(), o(1)], 0),
        ("inf_cancel_c", [s("inf")], [o()], 0xFF800000),
        ("inf_same_sign", [s("inf"), o()], [o(), s("inf")], f32(0, 0)),
        ("inf_times_inf", [s("inf", 1)], [s("inf")], f32(0, 100)),
        ("inf_times_subnormal", [s("inf")], [s("min_sub", 1)], 0),
        ("inf_c", [s("max")], [s("max")], 0xFF800000),
        ("inf_with_overflowing_finite", [s("inf"), s("max")], [o(), s("max")], 0x7F7FFFFF),
        ("qnan_with_inf_cancel", [s("inf"), s("qnan")], [o(), o()], 0xFF800000),
        # largest values
        ("max_products", [s("max")] * 8, [s("max")] * 8, 0),
        ("max_products_negative", [s("max", 1)] * 8, [s("max")] * 8, 0),
        ("max_c_cut", [s("max")], [s("max")], 0x7F7FFFFF),
        ("max_c_negative_cut", [s("max")], [s("max", 1)], 0xFF7FFFFF),
    ]
    if bf:
        cases += [
            # overflow by mode
            ("overflow", [e(127)], [o()], 0x7F7FFFFF),
            ("overflow_negative", [e(127, 1)], [o()], 0xFF7FFFFF),
            ("overflow_products", [e(127)] * 2, [o()] * 2, 0),
            ("overflow_carry", [e(52)], [e(51)], 0x7F7FFFFF),
            ("overflow_carry_negative", [e(52, 1)], [e(51)], 0xFF7FFFFF),
            ("overflow_carry_quarter", [e(52)], [e(50)], 0x7F7FFFFF),
            ("overflow_edge", [e(127, 0, 0x7F)], [e(0, 0, 0x01)], 0),
            ("below_overflow", [e(127, 0, 0x7F)], [o()], f32(0, 103, 0x7FFFFF)),
            # subnormal results and underflow
            ("dr84", [e(-100), e(-126)], [e(-30), e(-40)], 0),
            ("dr84_exact", [e(-100)], [e(-30)], 0),
            ("tiny_tie", [e(-75)], [e(-75)], 0),
            ("tiny_tie_negative", [e(-75, 1)], [e(-75)], 0),
            ("tiny_below_half", [e(-76)], [e(-75)], 0),
            ("tiny_round", [e(-70, 0, 0x55)], [e(-70, 0, 0x33)], 0),
            ("tiny_round_negative", [e(-70, 1, 0x55)], [e(-70, 0, 0x33)], 0),
            ("up_to_normal_uf", [s("min_normal"), e(-75)], [o(), e(-75, 1)], 0),
            ("up_to_normal", [s("min_normal"), e(-75)], [o(), e(-76, 1)], 0),
            ("subnormal_sum", [e(-120), e(-121)], [e(-10, 1), e(-9)], f32(0, -126) - 1),
            ("subnormal_inputs", [s("max_sub"), s("min_sub", 1)], [e(-5), e(10)], 0x00012345),
            ("deep_products", [e(-126)] * 8, [e(-126, k % 2, k) for k in range(8)], 0),
        ]
    else:
        cases += [
            ("dr84_like", [o(), s("min_sub")], [o(), s("min_sub")], 0),
            ("subnormal_products", [s("min_sub"), s("max_sub", 1)], [s("max_sub"), s("min_sub")], 0),
            ("subnormal_c_cut_by_product", [s("min_sub")], [s("min_sub")], 0x80000005),
            ("max_sum", [s("max")] * 8, [s("max")] * 8, f32(0, 40, 0x7FFFFF)),
        ]
    return cases


def rm_settings(rng):
    """Every static mode, and each mode once more through frm."""
    return [(rm, rng.randrange(8)) for rm in range(5)] + [(7, frm) for frm in range(5)]


# TILE BUILDERS
def pack(low, high):
    return high << 16 | low


def a_words_from_rows(rows):
    return [pack(rows[t // 4][2 * (t % 4)], rows[t // 4][2 * (t % 4) + 1]) for t in range(WARP)]


def b_words_from_columns(columns):
    return [pack(columns[t // 4][2 * (t % 4)], columns[t // 4][2 * (t % 4) + 1]) for t in range(WARP)]


def junk(fmt, rng):
    """Anything, including NaNs and infinities, for rows of A that are not read."""
    top = (1 << fmt.exp_bits) - 1
    if rng.random() < 0.5:
        return special(fmt, rng.choice(["snan", "qnan", "inf", "zero"]), rng.getrandbits(1))
    return rng.getrandbits(1 + fmt.exp_bits) << fmt.frac_bits | rng.getrandbits(fmt.frac_bits) | (top << fmt.frac_bits if rng.random() < 0.2 else 0)


def unread_rows(fmt, rng):
    return [[junk(fmt, rng) for _ in range(8)] for _ in range(4)]


def replicated(fmt, half, rng, a_row, b_column, c):
    """Every output computes the same dot product."""
    a_row = list(a_row) + [0] * (8 - len(a_row))
    b_column = list(b_column) + [0] * (8 - len(b_column))
    used = [a_row] * 4
    rows = used + unread_rows(fmt, rng) if half == 0 else unread_rows(fmt, rng) + used
    return a_words_from_rows(rows), b_words_from_columns([b_column] * 8), [c] * WARP


STYLES = ["clustered"] * 5 + ["wide"] * 2 + ["single"] * 2 + ["tiny", "huge", "carry"]


def random_element(fmt, rng, centre, spread, specials):
    if rng.random() < specials:
        return special(fmt, rng.choice(["zero", "zero", "inf", "qnan", "snan", "min_sub", "max_sub", "max"]),
                       rng.getrandbits(1))
    field = centre + bias(fmt) + rng.randint(-spread, spread)
    field = min(max(field, 0), (1 << fmt.exp_bits) - 2)
    return rng.getrandbits(1) << (fmt.exp_bits + fmt.frac_bits) | field << fmt.frac_bits | rng.getrandbits(fmt.frac_bits)


def random_c(rng, centre, spread):
    field = min(max(centre + 127 + rng.randint(-spread, spread), 0), 254)
    return rng.getrandbits(1) << 31 | field << 23 | rng.getrandbits(23)


def random_tile(fmt, rng, style):
    """Source words (A, B, C) of one random instruction."""
    top = {mo.FP16: 15, mo.BF16: 127}[fmt]
    low = {mo.FP16: -14, mo.BF16: -126}[fmt]
    if style == "clustered":
        centre = rng.randint(low, top)
        a = [[random_element(fmt, rng, centre, 2, 0.02) for _ in range(8)] for _ in range(8)]
        b = [[random_element(fmt, rng, 0, 2, 0.02) for _ in range(8)] for _ in range(8)]
        c = [random_c(rng, centre, 30) if rng.random() < 0.9 else 0 for _ in range(WARP)]
    elif style == "wide":
        a = [[random_element(fmt, rng, 0, top, 0.05) for _ in range(8)] for _ in range(8)]
        b = [[random_element(fmt, rng, 0, top, 0.05) for _ in range(8)] for _ in range(8)]
        c = [random_c(rng, 0, 127) if rng.random() < 0.8 else rng.getrandbits(32) for _ in range(WARP)]
    elif style == "single":
        a = [[0] * 8 for _ in range(8)]
        b = [[0] * 8 for _ in range(8)]
        centre = rng.randint(low, top)
        for row in a:
            row[rng.randrange(8)] = random_element(fmt, rng, centre, 3, 0)
        for column in b:
            column[rng.randrange(8)] = random_element(fmt, rng, 0, 3, 0)
        c = [random_c(rng, centre, 12) if rng.random() < 0.9 else 0 for _ in range(WARP)]
    elif style == "tiny":
        a = [[random_element(fmt, rng, low // 2, 4, 0.05) for _ in range(8)] for _ in range(8)]
        b = [[random_element(fmt, rng, low // 2 - 8, 6, 0.05) for _ in range(8)] for _ in range(8)]
        c = [random_c(rng, -130 if fmt == mo.BF16 else -40, 12) if rng.random() < 0.7 else 0 for _ in range(WARP)]
    elif style == "carry":
        centre = rng.randint(low // 2, top // 2)
        a = [[random_element(fmt, rng, centre, 2, 0) for _ in range(8)] for _ in range(8)]
        b = [[random_element(fmt, rng, 0, 2, 0) for _ in range(8)] for _ in range(8)]
        c = [rng.getrandbits(1) << 31 | min(max(2 * centre + 127 + rng.randint(18, 26), 1), 254) << 23
             | (0x7FFFFF - rng.randrange(4)) for _ in range(WARP)]
    elif style == "huge":
        a = [[random_element(fmt, rng, top - 2, 3, 0.02) for _ in range(8)] for _ in range(8)]
        b = [[random_element(fmt, rng, top - 2 if fmt == mo.BF16 else 10, 3, 0.02) for _ in range(8)] for _ in range(8)]
        c = [random_c(rng, 127, 4) if rng.random() < 0.5 else 0 for _ in range(WARP)]
    else:
        raise ValueError(style)
    a_words = a_words_from_rows(a)
    b_words = b_words_from_columns(b)
    if style == "clustered" and rng.random() < 0.5:
        c = cancelling_c(fmt, rng, a_words, b_words, c)
    return a_words, b_words, c


def cancelling_c(fmt, rng, a_words, b_words, c_words):
    """C close to minus the exact products, so most bits cancel."""
    half = rng.getrandbits(1)
    out = list(c_words)
    for thread in range(WARP):
        row, column = 4 * half + thread // 8, thread % 8
        a_row = [mo.a_element(a_words, row, k) for k in range(8)]
        b_column = [mo.b_element(b_words, k, column) for k in range(8)]
        if not mc.finite_inputs(fmt, a_row, b_column, 0):
            continue
        total = sum(mc.value(fmt, a) * mc.value(fmt, b) for a, b in zip(a_row, b_column))
        if total == 0:
            continue
        bits = to_binary32(-total, rng.randrange(5))
        if bits is not None:
            out[thread] = bits
    return out


def to_binary32(x, rm):
    """x rounded to binary32, or None past the range."""
    negative = x < 0
    magnitude = abs(x)
    scale = -(magnitude.denominator.bit_length() - 1)
    if magnitude.denominator != 1 << -scale:
        return None
    bits, _, _, overflow = mo.round_binary32(negative, magnitude.numerator, scale, rm)
    return None if overflow else bits


# INSTRUCTIONS
class Generator:
    def __init__(self):
        self.rng = random.Random(SEED)
        self.check = mc.CrossCheck()
        self.instructions = []

    def emit(self, fmt, half, rm, frm, a_words, b_words, c_words, mask=ALL_LANES):
        mode = frm if rm == 7 else rm
        assert mode < 5
        tags = TAG[fmt.name.lower()] | TAG[["rne", "rtz", "rdn", "rup", "rmm"][mode]]
        tags |= TAG["dynamic"] if rm == 7 else 0
        tags |= TAG["half_hi"] if half else 0
        outputs, flags = mo.mma(fmt, half, mode, a_words, b_words, c_words)
        for thread, out in enumerate(outputs):
            row, column = 4 * half + thread // 8, thread % 8
            a_row = [mo.a_element(a_words, row, k) for k in range(8)]
            b_column = [mo.b_element(b_words, k, column) for k in range(8)]
            self.check.output(fmt, a_row, b_column, c_words[thread], mode, out)
            tags |= self.tags_of(out, a_row + b_column, c_words[thread], fmt)
        results = [out.bits for out in outputs]
        if mask != ALL_LANES:
            tags = TAG["trap"] | TAG[fmt.name.lower()]
            flags = 0
            results = [0] * WARP
        rd = self.rng.randrange(32)
        self.instructions.append(dict(
            fmt=int(fmt == mo.BF16), half=half, rm=rm, frm=frm, mask=mask, warp=self.rng.randrange(16),
            rd=rd, rs1=self.rng.randrange(32), rs2=self.rng.randrange(32), flags=flags, tags=tags,
            rows=list(zip(a_words, b_words, c_words, results))))

    @staticmethod
    def tags_of(out, elements, c, fmt):
        tags = 0
        ops = [mo.unpack(fmt, x) for x in elements] + [mo.unpack(mo.BINARY32, c)]
        if any(op.kind == "nan" and not op.signaling for op in ops):
            tags |= TAG["qnan"]
        if any(op.signaling for op in ops):
            tags |= TAG["snan"]
        a_ops, b_ops = ops[:8], ops[8:16]
        if any({a.kind, b.kind} == {"inf", "zero"} for a, b in zip(a_ops, b_ops)):
            tags |= TAG["inf_zero"]
        if out.special == "nan" and out.flags & mo.NV and not any(op.kind == "nan" for op in ops) \
                and not tags & TAG["inf_zero"]:
            tags |= TAG["inf_cancel"]
        if out.special == "inf":
            tags |= TAG["inf_result"]
        if out.special == "zeros":
            tags |= TAG["all_zero"]
        if out.dropped:
            tags |= TAG["dropped"]
        if out.cancelled:
            tags |= TAG["cancelled"]
        if out.overflow:
            tags |= TAG["overflow"]
        if out.special is None and not out.cancelled and (out.bits & 0x7F800000) == 0 and out.bits & 0x7FFFFF:
            tags |= TAG["subnormal"]
        if out.flags & mo.UF:
            tags |= TAG["underflow"]
        return tags

    def trap(self):
        rng = self.rng
        fmt, _ = rng.choice(FORMATS)
        a, b, c = random_tile(fmt, rng, "wide")
        mask = rng.choice([ALL_LANES & ~(1 << rng.randrange(WARP)), rng.getrandbits(32) or 1, 0x0000FFFF,
                           0x7FFFFFFF, 1, ALL_LANES << rng.randrange(1, 32) & ALL_LANES])
        self.emit(fmt, rng.getrandbits(1), rng.randrange(5), rng.randrange(5), a, b, c, mask)


def check_examples():
    """The worked examples of the specification."""
    cases = [
        (mo.FP16, [0x3C00], [0x3C00], 0x33820000, mo.RNE, 0x3F800000, mo.NX),
        (mo.FP16, [0x3C00], [0x3C00], 0x33820000, mo.RUP, 0x3F800001, mo.NX),
        (mo.FP16, [0xBC00], [0x3C00], 0xB3820000, mo.RNE, 0xBF800000, mo.NX),
        (mo.FP16, [0xBC00], [0x3C00], 0xB3820000, mo.RDN, 0xBF800001, mo.NX),
        (mo.FP16, [0x0001], [0x3C00], 0x2B000000, mo.RNE, 0x33800000, mo.NX),
        (mo.BF16, [0x0D80, 0x0080], [0x3080, 0x2B80], 0, mo.RNE, 0x00080000, mo.NX | mo.UF),
        (mo.BF16, [0x0D80], [0x3080], 0, mo.RNE, 0x00080000, 0),
        (mo.FP16, [0x3C00, 0x0400], [0x3C00, 0x0400], 0xBF800000, mo.RNE, 0x00000000, mo.NX),
        (mo.FP16, [0x3C00, 0x0400], [0x3C00, 0x0400], 0xBF800000, mo.RDN, 0x80000000, mo.NX),
        (mo.FP16, [0x8000, 0x0000], [0x3C00, 0x3C00], 0x80000000, mo.RNE, 0x00000000, 0),
        (mo.FP16, [0x8000, 0x0000], [0x3C00, 0x3C00], 0x80000000, mo.RDN, 0x80000000, 0),
        (mo.FP16, [0x8000] * 8, [0x3C00] * 8, 0x80000000, mo.RUP, 0x80000000, 0),
        (mo.BF16, [0x7F00], [0x3F80], 0x7F7FFFFF, mo.RNE, 0x7F800000, mo.OF | mo.NX),
        (mo.BF16, [0x7F00], [0x3F80], 0x7F7FFFFF, mo.RTZ, 0x7F7FFFFF, mo.OF | mo.NX),
        (mo.FP16, [0x7C00, 0x3C00], [0x3C00, 0x7C00], 0x3F800000, mo.RNE, 0x7F800000, 0),
        (mo.FP16, [0x7C00], [0x3C00], 0xFF800000, mo.RNE, 0x7FC00000, mo.NV),
        (mo.FP16, [0x7C00, 0x3C00], [0x0000, 0x3C00], 0, mo.RNE, 0x7FC00000, mo.NV),
        (mo.FP16, [0x7E00], [0x3C00], 0x3F800000, mo.RNE, 0x7FC00000, 0),
        (mo.FP16, [0x7D00], [0x0000], 0, mo.RNE, 0x7FC00000, mo.NV),
    ]
    for fmt, a, b, c, rm, bits, flags in cases:
        out = mo.dot(fmt, a + [0] * (8 - len(a)), b + [0] * (8 - len(b)), c, rm)
        if (out.bits, out.flags) != (bits, flags):
            raise mc.CheckError(f"example {fmt.name} {a} {b} {c:08x} rm {rm}: model {out.bits:08x}/{out.flags:02x}, "
                                f"specification {bits:08x}/{flags:02x}")


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    try:
        check_examples()
        gen = Generator()
        rng = gen.rng

        # Directed dot products, each replicated over the tile, in every mode and both halves
        for fmt, _ in FORMATS:
            for _, a_row, b_column, c in directed(fmt):
                for rm, frm in rm_settings(rng):
                    half = rng.getrandbits(1)
                    gen.emit(fmt, half, rm, frm, *replicated(fmt, half, rng, a_row, b_column, c))
                    if rng.random() < 0.1:
                        gen.trap()

        # Random tiles
        for _ in range(700):
            fmt, _ = rng.choice(FORMATS)
            rm, frm = rng.choice(rm_settings(rng))
            gen.emit(fmt, rng.getrandbits(1), rm, frm, *random_tile(fmt, rng, rng.choice(STYLES)))
            if rng.random() < 0.08:
                gen.trap()
    except mc.CheckError as error:
        sys.exit(f"oracle check failed: {error}")

    if gen.check.exact < 2000 or gen.check.softfloat < 300:
        sys.exit(f"too few outputs for the cross-checks: {gen.check.exact} exact, {gen.check.softfloat} softfloat")
    hit = 0
    for inst in gen.instructions:
        hit |= inst["tags"]
    missing = [name for name in TAGS if not hit & TAG[name]]
    if missing:
        sys.exit(f"vectors miss cover tags: {', '.join(missing)}")

    for inst in gen.instructions:
        for word in (value for row in inst["rows"] for value in row):
            assert 0 <= word < 1 << 32, f"word {word:x} out of range"
    with open(outdir / "mma_vectors.hex", "w") as out:
        out.write(f"{len(gen.instructions):x}\n")
        for inst in gen.instructions:
            out.write("{fmt:x} {half:x} {rm:x} {frm:x} {mask:08x} {warp:x} {rd:x} {rs1:x} {rs2:x} {flags:02x} "
                      "{tags:08x}\n".format(**inst))
            for a, b, c, d in inst["rows"]:
                out.write(f"{a:08x} {b:08x} {c:08x} {d:08x}\n")
    traps = sum(1 for inst in gen.instructions if inst["mask"] != ALL_LANES)
    print(f"mma vectors: {len(gen.instructions)} instructions, {traps} of them trapping; "
          f"cross-checked {gen.check.exact} outputs against the exact sum and {gen.check.softfloat} "
          f"against softfloat")


if __name__ == "__main__":
    main()
