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
