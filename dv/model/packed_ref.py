import softfloatpy as sf

import packed_fp as pf

MODES = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]

FLAG_MAP = [
    (sf.ExceptionFlag.INEXACT, pf.NX),
    (sf.ExceptionFlag.UNDERFLOW, pf.UF),
    (sf.ExceptionFlag.OVERFLOW, pf.OF),
    (sf.ExceptionFlag.INFINITE, pf.DZ),
    (sf.ExceptionFlag.INVALID, pf.NV),
]


def _h(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def _s(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def _start(rm):
    sf.set_rounding_mode(MODES[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)


def _flags():
    raw = int(sf.get_exception_flags())
    return sum(bit for flag, bit in FLAG_MAP if raw & int(flag))


def softfloat_fp16(op, rm, a, b, c):
    """One FP16 element by SoftFloat; min, max and sign injection are not SoftFloat's."""
    _start(rm)
    if op in pf.FUSED:
        negate_product, negate_addend = pf.FUSED[op]
        x = _h(a ^ 0x8000) if negate_product else _h(a)
        z = _h(c ^ 0x8000) if negate_addend else _h(c)
        return _bits(sf.f16_mul_add(x, _h(b), z)), _flags()
    if op == "fadd":
        return _bits(sf.f16_add(_h(a), _h(b))), _flags()
    if op == "fsub":
        return _bits(sf.f16_sub(_h(a), _h(b))), _flags()
    if op == "fmul":
        return _bits(sf.f16_mul(_h(a), _h(b))), _flags()
    if op == "feq":
        return int(sf.f16_eq(_h(a), _h(b))), _flags()
    if op == "flt":
        return int(sf.f16_lt(_h(a), _h(b))), _flags()
    if op == "fle":
        return int(sf.f16_le(_h(a), _h(b))), _flags()
    if op == "narrow":
        return _bits(sf.f32_to_f16(_s(a))), _flags()
    if op == "widen":
        return _bits(sf.f16_to_f32(_h(a))), _flags()
    raise ValueError(op)


def routine_fp16(op, rm, a, b, c):
    """The same element by the rounding routine at FP16's parameters."""
    fmt = pf.FP16
    if op in pf.FUSED:
        return pf.fma(fmt, a, b, c, rm, *pf.FUSED[op])
    if op in ("fadd", "fsub"):
        return pf.add(fmt, a, b, rm, op == "fsub")
    if op == "fmul":
        return pf.mul(fmt, a, b, rm)
    if op in ("feq", "flt", "fle"):
        return pf.compare(fmt, op[1:], a, b)
    if op == "narrow":
        return pf.narrow(fmt, a, rm)
    if op == "widen":
        return pf.widen(fmt, a)
    raise ValueError(op)


def check_softfloat_nans():
    """SoftFloat gives RISC-V NaNs only with the RISC-V specialization; returns the faults found."""
    faults = []
    cases = [("sNaN + 1", "fadd", 0x7D00, 0x3C00, 0), ("inf x 0", "fmul", 0x7C00, 0x0000, 0)]
    for name, op, a, b, c in cases:
        got = softfloat_fp16(op, 0, a, b, c)
        if got != (0x7E00, pf.NV):
            faults.append(f"softfloat {name} in FP16 gives {got[0]:04x} flags {got[1]:02x}, not 7e00 with NV")
    return faults


def packed_fp16(op, rm, rs1, rs2, rd, select=0):
    """A whole FP16 lane from SoftFloat where SoftFloat has the operation, else from the routine."""
    if op in ("fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax"):
        return pf.packed(pf.FP16, op, rm, rs1, rs2, rd, select)
    if op == "fcvt.s.p":
        return softfloat_fp16("widen", rm, pf.element(rs1, select), 0, 0)
    if op == "fcvt.p.s":
        low, low_flags = softfloat_fp16("narrow", rm, rs1, 0, 0)
        high, high_flags = softfloat_fp16("narrow", rm, rs2, 0, 0)
        return high << 16 | low, low_flags | high_flags
    result = 0
    flags = 0
    for index in range(2):
        value, raised = softfloat_fp16(op, rm, pf.element(rs1, index), pf.element(rs2, index),
                                       pf.element(rd, index))
        result |= value << (index if op in ("feq", "flt", "fle") else 16 * index)
        flags |= raised
    return result, flags


def binary32_bf16(op, rm, a, b, c):
    """One BF16 element through SoftFloat's binary32 arithmetic and its BF16 conversion, or None
    where the binary32 step is inexact, because its result would then be rounded twice."""
    _start(rm)
    x, y, z = _s(a << 16), _s(b << 16), _s(c << 16)
    if op in ("feq", "flt", "fle"):
        compare = {"feq": sf.f32_eq, "flt": sf.f32_lt, "fle": sf.f32_le}[op]
        return int(compare(x, y)), _flags()
    if op in pf.FUSED:
        negate_product, negate_addend = pf.FUSED[op]
        x = _s((a ^ 0x8000) << 16) if negate_product else x
        z = _s((c ^ 0x8000) << 16) if negate_addend else z
        wide = sf.f32_mul_add(x, y, z)
    elif op == "fadd":
        wide = sf.f32_add(x, y)
    elif op == "fsub":
        wide = sf.f32_sub(x, y)
    elif op == "fmul":
        wide = sf.f32_mul(x, y)
    else:
        raise ValueError(op)
    flags = _flags()
    if flags & (pf.NX | pf.OF | pf.UF):
        return None
    sf.set_exception_flags(0)
    return _bits(sf.f32_to_bf16(wide)), flags | _flags()


def packed_bf16_check(op, rm, rs1, rs2, rd, select=0):
    """Faults of the routine on the elements of one BF16 lane where SoftFloat's binary32 path is
    exact, and the number of elements compared. Conversions are compared with SoftFloat's own."""
    if op == "fcvt.p.s":
        faults = []
        for source in (rs1, rs2):
            _start(rm)
            wide = _bits(sf.f32_to_bf16(_s(source))), _flags()
            if pf.narrow(pf.BF16, source, rm) != wide:
                faults.append(f"fcvt.bf2.s rm {rm} of {source:08x}: routine {pf.narrow(pf.BF16, source, rm)}, "
                              f"softfloat {wide}")
        return faults, 2
    if op == "fcvt.s.p":
        _start(rm)
        source = pf.element(rs1, select)
        wide = _bits(sf.bf16_to_f32(sf.BFloat16.from_bytes(source.to_bytes(2, "big")))), _flags()
        if pf.widen(pf.BF16, source) != wide:
            return [f"fcvt.s.bf2 of {source:04x}: routine {pf.widen(pf.BF16, source)}, softfloat {wide}"], 1
        return [], 1
    if op not in pf.FUSED and op not in ("fadd", "fsub", "fmul", "feq", "flt", "fle"):
        return [], 0
    faults = []
    compared = 0
    for index in range(2):
        a, b, c = pf.element(rs1, index), pf.element(rs2, index), pf.element(rd, index)
        wide = binary32_bf16(op, rm, a, b, c)
        if wide is None:
            continue
        compared += 1
        element, flags = pf.packed(pf.BF16, op, rm, a, b, c)
        element &= 1 if op in ("feq", "flt", "fle") else 0xFFFF
        if (element, flags) != wide:
            faults.append(f"{op}.bf2 rm {rm} element {a:04x} {b:04x} {c:04x}: routine {element:04x}/{flags:02x}, "
                          f"softfloat through binary32 {wide[0]:04x}/{wide[1]:02x}")
    return faults, compared
