from collections import namedtuple

RNE, RTZ, RDN, RUP, RMM = range(5)
NV, DZ, OF, UF, NX = 0x10, 0x08, 0x04, 0x02, 0x01
CANONICAL_NAN = 0x7FC00000
SIGN32 = 0x80000000
TILE = 8
GRID_OFFSET = 27  # addends are cut to multiples of 2^(E - 27)

Format = namedtuple("Format", "name exp_bits frac_bits")
FP16 = Format("FP16", 5, 10)
BF16 = Format("BF16", 8, 7)
BINARY32 = Format("binary32", 8, 23)

# kind is one of "zero", "finite", "inf", "nan"; a finite value is significand x 2^(exponent - frac_bits)
Operand = namedtuple("Operand", "kind sign significand exponent signaling")

# Per output: the result, its flags and what happened on the way, for coverage and the cross-checks
Output = namedtuple("Output", "bits flags special products dropped cancelled tiny overflow")


def unpack(fmt, bits):
    width = 1 + fmt.exp_bits + fmt.frac_bits
    sign = bits >> (width - 1) & 1
    field = bits >> fmt.frac_bits & ((1 << fmt.exp_bits) - 1)
    frac = bits & ((1 << fmt.frac_bits) - 1)
    bias = (1 << (fmt.exp_bits - 1)) - 1
    if field == (1 << fmt.exp_bits) - 1:
        if frac == 0:
            return Operand("inf", sign, 0, 0, False)
        return Operand("nan", sign, 0, 0, not frac >> (fmt.frac_bits - 1))
    if field == 0:
        if frac == 0:
            return Operand("zero", sign, 0, 0, False)
        return Operand("finite", sign, frac, 1 - bias, False)
    return Operand("finite", sign, frac | 1 << fmt.frac_bits, field - bias, False)


def _increment(rm, negative, odd, rest, half):
    if rm == RNE:
        return rest > half or (rest == half and odd)
    if rm == RTZ:
        return False
    if rm == RDN:
        return negative and rest != 0
    if rm == RUP:
        return not negative and rest != 0
    if rm == RMM:
        return rest >= half
    raise ValueError(f"rounding mode {rm}")


def _to_quantum(negative, magnitude, scale, quantum, rm):
    """Round magnitude x 2^scale to a multiple of 2^quantum; returns (count, inexact)."""
    if quantum <= scale:
        return magnitude << (scale - quantum), False
    shift = quantum - scale
    kept = magnitude >> shift
    rest = magnitude & ((1 << shift) - 1)
    up = _increment(rm, negative, kept & 1, rest, 1 << (shift - 1))
    return kept + int(up), rest != 0


def overflow_result(negative, rm):
    largest = 0x7F7FFFFF
    if rm == RTZ or (rm == RDN and not negative) or (rm == RUP and negative):
        magnitude = largest
    else:
        magnitude = 0x7F800000
    return magnitude | (SIGN32 if negative else 0)


def round_binary32(negative, magnitude, scale, rm):
    """Round +-magnitude x 2^scale (magnitude > 0) once to binary32.

    Returns (bits, inexact, tiny, overflow). Tininess is judged after rounding to 24 bits with
    an unbounded exponent."""
    top = scale + magnitude.bit_length() - 1
    unbounded, _ = _to_quantum(negative, magnitude, scale, top - 23, rm)
    tiny = unbounded.bit_length() - 1 + top - 23 < -126
    quantum = max(top - 23, -149)
    count, inexact = _to_quantum(negative, magnitude, scale, quantum, rm)
    if count == 1 << 24:
        count >>= 1
        quantum += 1
    sign = SIGN32 if negative else 0
    if count < 1 << 23:
        return sign | count, inexact, tiny, False
    biased = quantum + 150
    if biased >= 255:
        return overflow_result(negative, rm), True, False, True
    return sign | biased << 23 | (count & 0x7FFFFF), inexact, tiny, False


def dot(fmt, a_elements, b_elements, c, rm):
    """One output: the eight products of a row of A and a column of B, plus C."""
    a_ops = [unpack(fmt, x) for x in a_elements]
    b_ops = [unpack(fmt, x) for x in b_elements]
    c_op = unpack(BINARY32, c)
    products = sum(1 for a, b in zip(a_ops, b_ops) if a.kind == "finite" and b.kind == "finite")

    # SPECIAL CASES
    invalid = any(op.signaling for op in a_ops + b_ops + [c_op])
    nan = any(op.kind == "nan" for op in a_ops + b_ops + [c_op])
    infinities = set()
    for a, b in zip(a_ops, b_ops):
        if a.kind == "nan" or b.kind == "nan":
            continue
        if {a.kind, b.kind} == {"inf", "zero"}:
            invalid = nan = True
        elif "inf" in (a.kind, b.kind):
            infinities.add(a.sign ^ b.sign)
    if c_op.kind == "inf":
        infinities.add(c_op.sign)
    if len(infinities) == 2:
        invalid = nan = True
    if nan:
        return Output(CANONICAL_NAN, NV if invalid else 0, "nan", products, False, False, False, False)
    if infinities:
        sign = infinities.pop()
        return Output(0x7F800000 | sign << 31, 0, "inf", products, False, False, False, False)

    # ADDENDS: (sign, significand, exponent of its last bit, alignment exponent)
    addends = []
    zero_signs = []
    for a, b in zip(a_ops, b_ops):
        if a.kind == "zero" or b.kind == "zero":
            zero_signs.append(a.sign ^ b.sign)
        else:
            lsb = a.exponent + b.exponent - 2 * fmt.frac_bits
            addends.append((a.sign ^ b.sign, a.significand * b.significand, lsb,
                            a.exponent + b.exponent + 1))
    if c_op.kind == "zero":
        zero_signs.append(c_op.sign)
    else:
        addends.append((c_op.sign, c_op.significand, c_op.exponent - 23, c_op.exponent))

    if not addends:
        negative = all(zero_signs) or (rm == RDN and any(zero_signs))
        return Output(SIGN32 if negative else 0, 0, "zeros", 0, False, False, False, False)

    # TRUNCATE AND SUM
    grid = max(addend[3] for addend in addends) - GRID_OFFSET
    total = 0
    dropped = False
    for sign, significand, lsb, _ in addends:
        if lsb >= grid:
            part = significand << (lsb - grid)
        else:
            part = significand >> (grid - lsb)
            dropped |= significand & ((1 << (grid - lsb)) - 1) != 0
        total += -part if sign else part

    if total == 0:
        bits = SIGN32 if rm == RDN else 0
        return Output(bits, NX if dropped else 0, None, products, dropped, True, False, False)

    # ROUND ONCE
    bits, inexact, tiny, overflow = round_binary32(total < 0, abs(total), grid, rm)
    flags = 0
    if inexact or dropped:
        flags |= NX
    if tiny and flags & NX:
        flags |= UF
    if overflow:
        flags |= OF | NX
    return Output(bits, flags, None, products, dropped, False, tiny, overflow)


def a_element(words, row, column):
    return words[4 * row + column // 2] >> (16 * (column % 2)) & 0xFFFF


def b_element(words, row, column):
    return words[4 * column + row // 2] >> (16 * (row % 2)) & 0xFFFF


def mma(fmt, half, rm, a_words, b_words, c_words):
    """The whole instruction: 32 outputs, word t for thread t, and the ORed flags."""
    outputs = []
    for thread in range(32):
        row, column = thread // 8, thread % 8
        a_row = [a_element(a_words, 4 * half + row, k) for k in range(TILE)]
        b_column = [b_element(b_words, k, column) for k in range(TILE)]
        outputs.append(dot(fmt, a_row, b_column, c_words[thread], rm))
    flags = 0
    for out in outputs:
        flags |= out.flags
    return outputs, flags
