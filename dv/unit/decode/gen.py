#!/usr/bin/env python3
"""Assemble decoder test instructions and write them with their expected micro-ops.

Expected fields come from each instruction's mnemonic and operands as written, following the
RISC-V encoding rules and the SIMT extension tables of the interface specification.
"""
import pathlib
import subprocess
import sys
import tempfile

# Encodings of sct_pkg
PIPE = {"ALU": 0, "FMA": 1, "SFU": 2, "LSU": 3, "MMA": 4, "NONE": 5}
ALU = {n: i for i, n in enumerate(
    "ADD SUB SLL SLT SLTU XOR SRL SRA OR AND LUI AUIPC MUL MULH MULHSU MULHU DIV DIVU REM REMU "
    "BEQ BNE BLT BGE BLTU BGEU JAL JALR ID VOTE_ALL VOTE_ANY VOTE_UNI BALLOT SHFL_IDX SHFL_UP "
    "SHFL_DN SHFL_XOR CSRRW CSRRS CSRRC CB_ADD CB_WAIT YIELD EXIT BAR_SYNC".split())}
FMA = {n: i for i, n in enumerate(
    "FMADD FMSUB FNMSUB FNMADD FADD FSUB FMUL FSGNJ FSGNJN FSGNJX FMIN FMAX FCVT_WS FCVT_WUS "
    "FCVT_SW FCVT_SWU FMV_XW FMV_WX FEQ FLT FLE FCLASS".split())}
SFU = {n: i for i, n in enumerate("FDIV FSQRT RCP RSQ EXP2 LOG2 SIN COS".split())}
PK = {n: 32 + i for i, n in enumerate(
    "FMADD FMSUB FNMSUB FNMADD FADD FSUB FMUL FSGNJ FSGNJN FSGNJX FMIN FMAX FCVT_PS FCVT_SP "
    "FEQ FLT FLE".split())}
KIND = {"LOAD": 0, "STORE": 1, "AMO": 2, "LR": 3, "SC": 4, "FENCE": 5}
SIZE = {"b": 0, "h": 1, "w": 2}
AMO = {n: i for i, n in enumerate("lr sc swap add xor and or min max minu maxu".split())}
CAUSE = {"ILLEGAL_INSN": 1, "ILLEGAL_REG": 2, "ECALL": 11, "EBREAK": 12}

# uop_t fields from the most significant end
FIELDS = [("pipe", 3), ("func", 6), ("rd", 6), ("rd_we", 1), ("rs1", 6), ("rs1_re", 1),
          ("rs2", 6), ("rs2_re", 1), ("rs3", 6), ("rs3_re", 1), ("imm", 32), ("use_imm", 1),
          ("rm", 3), ("ctrl", 1), ("serial", 1), ("shared", 1), ("kind", 3), ("size", 2),
          ("sign_ext", 1), ("amo", 4), ("aq", 1), ("rl", 1), ("trap", 4)]


def reg(name):
    """x5 -> (0, 5), f7 -> (1, 7)."""
    return (1 if name[0] == "f" else 0, int(name[1:]))


def uop(limit, **f):
    """Apply the x0 and register range rules to the fields of a legal instruction."""
    u = {name: 0 for name, _ in FIELDS}
    u.update(f)
    for src in ("rs1", "rs2", "rs3"):
        if src in f:
            u[src + "_re"] = 1
    if "rd" in f:
        u["rd_we"] = 1
        if f["rd"] == (0, 0):
            u["rd_we"] = 0
    used = [u[r] for r in ("rs1", "rs2", "rs3") if u[r + "_re"]]
    if u["rd_we"]:
        used.append(u["rd"])
    for r in ("rd", "rs1", "rs2", "rs3"):
        if not u[r + "_we" if r == "rd" else r + "_re"]:
            u[r] = (0, 0)
    if any(num >= limit for _, num in used):
        return trap("ILLEGAL_REG")
    return u


def trap(cause):
    u = {name: 0 for name, _ in FIELDS}
    u.update(pipe=PIPE["NONE"], ctrl=1, trap=CAUSE[cause])
    return u


def pack(u):
    value = 0
    for name, width in FIELDS:
        v = u[name]
        if isinstance(v, tuple):
            v = (v[0] << 5) | v[1]
        value = (value << width) | (v & ((1 << width) - 1))
    return value


def cases():
    """(assembly, reg limit R/2, expected fields)."""
    L = 32
    out = []

    def add(asm, expect, limit=L):
        out.append((asm, limit, expect))

    # RV32I
    for op in ("add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"):
        add(f"{op} x5, x6, x7", uop(L, func=ALU[op.upper()], rd=reg("x5"), rs1=reg("x6"), rs2=reg("x7")))
    for op, name, imm in (("addi", "ADD", -12), ("slti", "SLT", 5), ("sltiu", "SLTU", 2047),
                          ("xori", "XOR", -1), ("ori", "OR", 0x55), ("andi", "AND", -2048)):
        add(f"{op} x3, x4, {imm}", uop(L, func=ALU[name], rd=reg("x3"), rs1=reg("x4"), imm=imm, use_imm=1))
    add("slli x3, x4, 31", uop(L, func=ALU["SLL"], rd=reg("x3"), rs1=reg("x4"), imm=31, use_imm=1))
    add("srli x3, x4, 7", uop(L, func=ALU["SRL"], rd=reg("x3"), rs1=reg("x4"), imm=7, use_imm=1))
    add("srai x3, x4, 7", uop(L, func=ALU["SRA"], rd=reg("x3"), rs1=reg("x4"), imm=0x400 | 7, use_imm=1))
    add("lui x9, 0xfffff", uop(L, func=ALU["LUI"], rd=reg("x9"), imm=0xfffff << 12, use_imm=1))
    add("auipc x9, 0x12345", uop(L, func=ALU["AUIPC"], rd=reg("x9"), imm=0x12345 << 12, use_imm=1))
    add("addi x0, x0, 0", uop(L, func=ALU["ADD"], rd=reg("x0"), rs1=reg("x0"), imm=0, use_imm=1))
    add("jal x1, .+2048", uop(L, func=ALU["JAL"], rd=reg("x1"), imm=2048, ctrl=1))
    add("jal x0, .-4", uop(L, func=ALU["JAL"], rd=reg("x0"), imm=-4, ctrl=1))
    add("jalr x1, -8(x5)", uop(L, func=ALU["JALR"], rd=reg("x1"), rs1=reg("x5"), imm=-8, use_imm=1, ctrl=1))
    for op in ("beq", "bne", "blt", "bge", "bltu", "bgeu"):
        add(f"{op} x10, x11, .-4096", uop(L, func=ALU[op.upper()], rs1=reg("x10"), rs2=reg("x11"), imm=-4096, ctrl=1))
    add("beq x1, x2, .+12", uop(L, func=ALU["BEQ"], rs1=reg("x1"), rs2=reg("x2"), imm=12, ctrl=1))
    for op, size, sign in (("lb", "b", 1), ("lh", "h", 1), ("lw", "w", 1), ("lbu", "b", 0), ("lhu", "h", 0)):
        add(f"{op} x5, -3(x6)", uop(L, pipe=PIPE["LSU"], rd=reg("x5"), rs1=reg("x6"), imm=-3, use_imm=1,
                                    kind=KIND["LOAD"], size=SIZE[size], sign_ext=sign))
    for op, size in (("sb", "b"), ("sh", "h"), ("sw", "w")):
        add(f"{op} x7, 100(x6)", uop(L, pipe=PIPE["LSU"], rs1=reg("x6"), rs2=reg("x7"), imm=100,
                                     kind=KIND["STORE"], size=SIZE[size]))
    add("fence rw, rw", uop(L, pipe=PIPE["LSU"], kind=KIND["FENCE"], serial=1))
    add(".insn i 0x0f, 1, x0, x0, 0", trap("ILLEGAL_INSN"))  # fence.i
    add("ecall", trap("ECALL"))
    add("ebreak", trap("EBREAK"))
    add("wfi", trap("ILLEGAL_INSN"))
    add("mret", trap("ILLEGAL_INSN"))
    add(".word 0x00000000", trap("ILLEGAL_INSN"))

    # CSR
    add("csrrw x5, fcsr, x6", uop(L, func=ALU["CSRRW"], rd=reg("x5"), rs1=reg("x6"), imm=3 | (6 << 12), serial=1))
    add("csrrs x5, fflags, x0", uop(L, func=ALU["CSRRS"], rd=reg("x5"), rs1=reg("x0"), imm=1, serial=1))
    add("csrrci x0, frm, 5", uop(L, func=ALU["CSRRC"], rd=reg("x0"), imm=2 | (5 << 12), use_imm=1, serial=1))
    add("csrrsi x4, fcsr, 31", uop(L, func=ALU["CSRRS"], rd=reg("x4"), imm=3 | (31 << 12), use_imm=1, serial=1))
    add("csrrs x5, cycle, x0", trap("ILLEGAL_INSN"))
    add("csrrw x5, 0x004, x6", trap("ILLEGAL_INSN"))

    # M
    for op in ("mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"):
        add(f"{op} x1, x2, x3", uop(L, func=ALU[op.upper()], rd=reg("x1"), rs1=reg("x2"), rs2=reg("x3")))

    # A
    add("lr.w.aq x5, (x6)", uop(L, pipe=PIPE["LSU"], rd=reg("x5"), rs1=reg("x6"), kind=KIND["LR"],
                                size=SIZE["w"], amo=AMO["lr"], aq=1))
    add("sc.w.rl x5, x7, (x6)", uop(L, pipe=PIPE["LSU"], rd=reg("x5"), rs1=reg("x6"), rs2=reg("x7"),
                                    kind=KIND["SC"], size=SIZE["w"], amo=AMO["sc"], rl=1))
    for op in ("swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu"):
        add(f"amo{op}.w.aqrl x5, x7, (x6)", uop(L, pipe=PIPE["LSU"], rd=reg("x5"), rs1=reg("x6"), rs2=reg("x7"),
                                                kind=KIND["AMO"], size=SIZE["w"], amo=AMO[op], aq=1, rl=1))

    # F
    add("flw f5, 16(x6)", uop(L, pipe=PIPE["LSU"], rd=reg("f5"), rs1=reg("x6"), imm=16, use_imm=1,
                              kind=KIND["LOAD"], size=SIZE["w"], sign_ext=1))
    add("fsw f7, -16(x6)", uop(L, pipe=PIPE["LSU"], rs1=reg("x6"), rs2=reg("f7"), imm=-16,
                               kind=KIND["STORE"], size=SIZE["w"]))
    rms = {"rne": 0, "rtz": 1, "rdn": 2, "rup": 3, "rmm": 4, "dyn": 7}
    for op, rm in (("fadd", "rne"), ("fsub", "rtz"), ("fmul", "dyn")):
        add(f"{op}.s f1, f2, f3, {rm}", uop(L, pipe=PIPE["FMA"], func=FMA[op.upper()], rd=reg("f1"), rs1=reg("f2"),
                                            rs2=reg("f3"), rm=rms[rm]))
    for op, name in (("fmadd", "FMADD"), ("fmsub", "FMSUB"), ("fnmsub", "FNMSUB"), ("fnmadd", "FNMADD")):
        add(f"{op}.s f1, f2, f3, f4, rmm", uop(L, pipe=PIPE["FMA"], func=FMA[name], rd=reg("f1"), rs1=reg("f2"),
                                               rs2=reg("f3"), rs3=reg("f4"), rm=4))
    add("fdiv.s f1, f2, f3, rup", uop(L, pipe=PIPE["SFU"], func=SFU["FDIV"], rd=reg("f1"), rs1=reg("f2"),
                                      rs2=reg("f3"), rm=3))
    add("fsqrt.s f1, f2, rdn", uop(L, pipe=PIPE["SFU"], func=SFU["FSQRT"], rd=reg("f1"), rs1=reg("f2"), rm=2))
    for op in ("fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax"):
        add(f"{op}.s f8, f9, f10", uop(L, pipe=PIPE["FMA"], func=FMA[op.upper()], rd=reg("f8"), rs1=reg("f9"),
                                       rs2=reg("f10")))
    for op, name in (("feq", "FEQ"), ("flt", "FLT"), ("fle", "FLE")):
        add(f"{op}.s x8, f9, f10", uop(L, pipe=PIPE["FMA"], func=FMA[name], rd=reg("x8"), rs1=reg("f9"),
                                       rs2=reg("f10")))
    add("fcvt.w.s x8, f9, rtz", uop(L, pipe=PIPE["FMA"], func=FMA["FCVT_WS"], rd=reg("x8"), rs1=reg("f9"), rm=1))
    add("fcvt.wu.s x8, f9, dyn", uop(L, pipe=PIPE["FMA"], func=FMA["FCVT_WUS"], rd=reg("x8"), rs1=reg("f9"), rm=7))
    add("fcvt.s.w f8, x9, rne", uop(L, pipe=PIPE["FMA"], func=FMA["FCVT_SW"], rd=reg("f8"), rs1=reg("x9"), rm=0))
    add("fcvt.s.wu f8, x9, rmm", uop(L, pipe=PIPE["FMA"], func=FMA["FCVT_SWU"], rd=reg("f8"), rs1=reg("x9"), rm=4))
    add("fmv.x.w x8, f9", uop(L, pipe=PIPE["FMA"], func=FMA["FMV_XW"], rd=reg("x8"), rs1=reg("f9")))
    add("fmv.w.x f8, x9", uop(L, pipe=PIPE["FMA"], func=FMA["FMV_WX"], rd=reg("f8"), rs1=reg("x9")))
    add("fclass.s x8, f9", uop(L, pipe=PIPE["FMA"], func=FMA["FCLASS"], rd=reg("x8"), rs1=reg("f9")))
    add("fclass.s x0, f9", uop(L, pipe=PIPE["FMA"], func=FMA["FCLASS"], rd=reg("x0"), rs1=reg("f9")))
    add("fadd.s f0, f1, f2, rne", uop(L, pipe=PIPE["FMA"], func=FMA["FADD"], rd=reg("f0"), rs1=reg("f1"), rs2=reg("f2")))
    add(".insn r 0x53, 5, 0, f1, f2, f3", trap("ILLEGAL_INSN"))  # reserved rm
    add(".insn r 0x53, 6, 0x08, f1, f2, f3", trap("ILLEGAL_INSN"))
    add(".insn r 0x53, 0, 0x01, f1, f2, f3", trap("ILLEGAL_INSN"))  # fadd.d

    # SIMT extension, custom-0
    for sel in range(7):
        add(f".insn i 0x0b, 0, x5, x0, {sel}", uop(L, func=ALU["ID"], rd=reg("x5"), imm=sel, use_imm=1))
    add(".insn i 0x0b, 0, x5, x0, 7", trap("ILLEGAL_INSN"))
    add(".insn i 0x0b, 0, x5, x1, 0", trap("ILLEGAL_INSN"))
    add(".insn i 0x0b, 1, x0, x0, 5", uop(L, func=ALU["CB_ADD"], imm=5, ctrl=1))
    add(".insn i 0x0b, 1, x0, x0, 0x10f", uop(L, func=ALU["CB_WAIT"], imm=15, ctrl=1))
    add(".insn i 0x0b, 1, x0, x0, 0x200", uop(L, func=ALU["YIELD"], ctrl=1))
    add(".insn i 0x0b, 1, x0, x0, 0x300", uop(L, func=ALU["EXIT"], ctrl=1))
    add(".insn i 0x0b, 1, x0, x0, 0x400", uop(L, func=ALU["BAR_SYNC"], ctrl=1))
    add(".insn i 0x0b, 1, x0, x0, 0x201", trap("ILLEGAL_INSN"))
    add(".insn i 0x0b, 1, x0, x0, 0x500", trap("ILLEGAL_INSN"))
    add(".insn i 0x0b, 1, x1, x0, 0x300", trap("ILLEGAL_INSN"))
    add(".insn i 0x0b, 1, x0, x2, 0x005", trap("ILLEGAL_INSN"))
    for imm, name in enumerate(("VOTE_ALL", "VOTE_ANY", "VOTE_UNI", "BALLOT")):
        add(f".insn i 0x0b, 2, x5, x6, {imm}", uop(L, func=ALU[name], rd=reg("x5"), rs1=reg("x6")))
    add(".insn i 0x0b, 2, x5, x6, 4", trap("ILLEGAL_INSN"))
    for f7, name in enumerate(("SHFL_IDX", "SHFL_UP", "SHFL_DN", "SHFL_XOR")):
        add(f".insn r 0x0b, 3, {f7}, x5, x6, x7", uop(L, func=ALU[name], rd=reg("x5"), rs1=reg("x6"), rs2=reg("x7")))
    add(".insn r 0x0b, 3, 4, x5, x6, x7", trap("ILLEGAL_INSN"))
    for op, name in enumerate(("RCP", "RSQ", "EXP2", "LOG2", "SIN", "COS")):
        add(f".insn i 0x0b, 4, f5, f6, {op}", uop(L, pipe=PIPE["SFU"], func=SFU[name], rd=reg("f5"), rs1=reg("f6")))
    add(".insn i 0x0b, 4, f5, f6, 6", trap("ILLEGAL_INSN"))
    add(".insn i 0x0b, 5, x5, x6, 0", trap("ILLEGAL_INSN"))

    # SIMT extension, shared memory
    for f3, (size, sign) in {0: ("b", 1), 1: ("h", 1), 2: ("w", 1), 4: ("b", 0), 5: ("h", 0)}.items():
        add(f".insn i 0x2b, {f3}, x5, x6, -20", uop(L, pipe=PIPE["LSU"], rd=reg("x5"), rs1=reg("x6"), imm=-20,
                                                   use_imm=1, kind=KIND["LOAD"], shared=1, size=SIZE[size],
                                                   sign_ext=sign))
    add(".insn i 0x2b, 3, x5, x6, 0", trap("ILLEGAL_INSN"))
    for f3, size in enumerate("bhw"):
        add(f".insn s 0x5b, {f3}, x7, 36(x6)", uop(L, pipe=PIPE["LSU"], rs1=reg("x6"), rs2=reg("x7"), imm=36,
                                                  kind=KIND["STORE"], shared=1, size=SIZE[size]))
    add(".insn s 0x5b, 4, x7, 0(x6)", trap("ILLEGAL_INSN"))
    for funct5, op in ((0x00, "add"), (0x01, "swap"), (0x04, "xor"), (0x0C, "and"), (0x08, "or"),
                       (0x10, "min"), (0x14, "max"), (0x18, "minu"), (0x1C, "maxu")):
        for low in (0, 3):
            add(f".insn r 0x5b, 3, {(funct5 << 2) | low}, x5, x6, x7",
                uop(L, pipe=PIPE["LSU"], rd=reg("x5"), rs1=reg("x6"), rs2=reg("x7"), kind=KIND["AMO"], shared=1,
                    size=SIZE["w"], amo=AMO[op]))
    add(".insn r 0x5b, 3, 0x08, x5, x6, x7", trap("ILLEGAL_INSN"))  # LR code is not a shared atomic

    # Packed FP16 and BF16, custom-3
    def packed(funct5, fmt, f3, rd, rs1, rs2, bit26=0):
        return f".insn r 0x7b, {f3}, {(funct5 << 2) | (bit26 << 1) | fmt}, {rd}, {rs1}, {rs2}"

    valid = set()
    for fmt in (0, 1):
        for funct5, name in ((0, "FADD"), (1, "FSUB"), (2, "FMUL"), (8, "FCVT_PS")):
            for f3 in range(8):
                valid.add((funct5, f3))
                expect = uop(L, pipe=PIPE["FMA"], func=PK[name], rd=reg("f1"), rs1=reg("f2"),
                             rs2=reg("f3"), rm=f3, imm=fmt)
                add(packed(funct5, fmt, f3, "f1", "f2", "f3"),
                    trap("ILLEGAL_INSN") if f3 in (5, 6) else expect)
        for funct5, names in ((4, ("FSGNJ", "FSGNJN", "FSGNJX")), (5, ("FMIN", "FMAX"))):
            for f3 in range(8):
                valid.add((funct5, f3))
                expect = trap("ILLEGAL_INSN")
                if f3 < len(names):
                    expect = uop(L, pipe=PIPE["FMA"], func=PK[names[f3]], rd=reg("f7"), rs1=reg("f8"),
                                 rs2=reg("f9"), imm=fmt)
                add(packed(funct5, fmt, f3, "f7", "f8", "f9"), expect)
        for f3 in range(8):
            valid.add((9, f3))
            for k in (0, 1, 2, 3, 16, 31):
                expect = trap("ILLEGAL_INSN")
                if f3 == 0 and k < 2:
                    expect = uop(L, pipe=PIPE["FMA"], func=PK["FCVT_SP"], rd=reg("f4"), rs1=reg("f5"),
                                 imm=fmt | (k << 1))
                add(packed(9, fmt, f3, "f4", "f5", f"x{k}"), expect)
        for f3 in range(8):
            valid.add((20, f3))
            for rd in ("x6", "x0"):
                expect = trap("ILLEGAL_INSN")
                if f3 < 3:
                    expect = uop(L, pipe=PIPE["FMA"], func=PK[("FLE", "FLT", "FEQ")[f3]], rd=reg(rd),
                                 rs1=reg("f10"), rs2=reg("f11"), imm=fmt)
                add(packed(20, fmt, f3, rd, "f10", "f11"), expect)
        for funct5, name in ((24, "FMADD"), (25, "FMSUB"), (26, "FNMSUB"), (27, "FNMADD")):
            for f3 in range(8):
                valid.add((funct5, f3))
                expect = uop(L, pipe=PIPE["FMA"], func=PK[name], rd=reg("f12"), rs1=reg("f13"),
                             rs2=reg("f14"), rs3=reg("f12"), rm=f3, imm=fmt)
                add(packed(funct5, fmt, f3, "f12", "f13", "f14"),
                    trap("ILLEGAL_INSN") if f3 in (5, 6) else expect)
        # Bit 26 set on every function outside the matrix encodings (function 0000x), and every
        # function value not in the table
        for funct5 in range(32):
            if funct5 >= 2:
                add(packed(funct5, fmt, 0, "f1", "f2", "f3", bit26=1), trap("ILLEGAL_INSN"))
            if not any(f == funct5 for f, _ in valid):
                for f3 in (0, 7):
                    add(packed(funct5, fmt, f3, "f1", "f2", "f3"), trap("ILLEGAL_INSN"))
    # Matrix multiply-accumulate: bit 26 set, bit 27 the half of A, bit 25 the format
    for fmt in (0, 1):
        for half in (0, 1):
            for f3 in range(8):
                expect = uop(L, pipe=PIPE["MMA"], rd=reg("f5"), rs1=reg("f6"), rs2=reg("f7"),
                             rs3=reg("f5"), rm=f3, imm=fmt | (half << 1))
                add(packed(half, fmt, f3, "f5", "f6", "f7", bit26=1),
                    trap("ILLEGAL_INSN") if f3 in (5, 6) else expect)
    # Register range of the matrix forms, R = 16
    add(packed(0, 0, 7, "f7", "f6", "f5", bit26=1),
        uop(8, pipe=PIPE["MMA"], rd=reg("f7"), rs1=reg("f6"), rs2=reg("f5"), rs3=reg("f7"), rm=7), 8)
    add(packed(1, 1, 0, "f8", "f1", "f2", bit26=1), trap("ILLEGAL_REG"), 8)  # rd read as a source
    add(packed(0, 1, 0, "f1", "f9", "f2", bit26=1), trap("ILLEGAL_REG"), 8)
    add(packed(1, 0, 0, "f1", "f2", "f31", bit26=1), trap("ILLEGAL_REG"), 8)
    add(packed(0, 0, 6, "f9", "f1", "f2", bit26=1), trap("ILLEGAL_INSN"), 8)  # illegal encoding wins
    add(packed(2, 0, 0, "f1", "f1", "f9", bit26=1), trap("ILLEGAL_INSN"), 8)

    # Register range of the packed forms, R = 16
    add(packed(24, 0, 0, "f8", "f1", "f2"), trap("ILLEGAL_REG"), 8)  # rd read as a source
    add(packed(27, 1, 7, "f7", "f1", "f2"),
        uop(8, pipe=PIPE["FMA"], func=PK["FNMADD"], rd=reg("f7"), rs1=reg("f1"), rs2=reg("f2"),
            rs3=reg("f7"), rm=7, imm=1), 8)
    add(packed(0, 0, 0, "f1", "f2", "f8"), trap("ILLEGAL_REG"), 8)
    add(packed(8, 1, 0, "f1", "f9", "f2"), trap("ILLEGAL_REG"), 8)
    add(packed(9, 0, 0, "f7", "f7", "x1"),
        uop(8, pipe=PIPE["FMA"], func=PK["FCVT_SP"], rd=reg("f7"), rs1=reg("f7"), imm=2), 8)
    add(packed(9, 1, 0, "f8", "f1", "x0"), trap("ILLEGAL_REG"), 8)
    add(packed(20, 0, 2, "x8", "f1", "f2"), trap("ILLEGAL_REG"), 8)
    add(packed(20, 0, 2, "x0", "f1", "f7"),
        uop(8, pipe=PIPE["FMA"], func=PK["FEQ"], rd=reg("x0"), rs1=reg("f1"), rs2=reg("f7")), 8)
    add(packed(24, 0, 0, "f9", "f1", "f2", bit26=1), trap("ILLEGAL_INSN"), 8)  # illegal encoding wins
    add(packed(4, 1, 3, "f9", "f1", "f2"), trap("ILLEGAL_INSN"), 8)

    # Register range, R = 16
    add("add x7, x6, x5", uop(8, func=ALU["ADD"], rd=reg("x7"), rs1=reg("x6"), rs2=reg("x5")), 8)
    add("add x8, x6, x5", trap("ILLEGAL_REG"), 8)
    add("add x0, x9, x5", trap("ILLEGAL_REG"), 8)
    add("add x0, x1, x2", uop(8, func=ALU["ADD"], rd=reg("x0"), rs1=reg("x1"), rs2=reg("x2")), 8)
    add("sw x31, 0(x1)", trap("ILLEGAL_REG"), 8)
    add("fmadd.s f1, f2, f3, f8", trap("ILLEGAL_REG"), 8)
    add("fcvt.s.w f7, x8", trap("ILLEGAL_REG"), 8)
    add("lui x31, 1", trap("ILLEGAL_REG"), 16)
    add("lui x15, 1", uop(16, func=ALU["LUI"], rd=reg("x15"), imm=0x1000, use_imm=1), 16)
    add("beq x0, x4, .+8", uop(4, func=ALU["BEQ"], rs1=reg("x0"), rs2=reg("x4"), imm=8, ctrl=1), 4)
    add(".insn i 0x0b, 0, x5, x0, 7", trap("ILLEGAL_INSN"), 4)  # illegal encoding wins
    return out


def assemble(lines, workdir):
    src = workdir / "t.s"
    obj = workdir / "t.o"
    binary = workdir / "t.bin"
    src.write_text(".option norvc\n.text\n" + "\n".join(lines) + "\n")
    subprocess.run(["riscv64-unknown-elf-as", "-march=rv32imaf", "-mabi=ilp32", "-o", str(obj), str(src)],
                   check=True)
    subprocess.run(["riscv64-unknown-elf-objcopy", "-O", "binary", "-j", ".text", str(obj), str(binary)],
                   check=True)
    data = binary.read_bytes()
    words = [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]
    if len(words) != len(lines):
        sys.exit(f"assembled {len(words)} words for {len(lines)} lines")
    return words


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    table = cases()
    with tempfile.TemporaryDirectory() as tmp:
        words = assemble([asm for asm, _, _ in table], pathlib.Path(tmp))
    with open(outdir / "decode.txt", "w") as out:
        for (asm, limit, expect), word in zip(table, words):
            out.write(f"{word:08x} {limit:02x} {pack(expect):023x}\n")
    with open(outdir / "decode_asm.txt", "w") as out:
        for asm, _, _ in table:
            out.write(asm + "\n")
    print(f"{len(table)} vectors")


if __name__ == "__main__":
    main()
