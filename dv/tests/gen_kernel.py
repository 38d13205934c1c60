#!/usr/bin/env python3
import argparse
import random

# x8 holds the thread's result area and x10 its index; neither is a destination.
DEST = ["x5", "x6", "x7", "x9", "x11", "x12", "x13", "x14", "x15"]
SRC = DEST + ["x0", "x10"]
FREGS = [f"f{n}" for n in range(16)]
RMS = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]

HEADER = """#include "sct.inc"

  .section .text.kernel
  .globl kernel
kernel:
  sct.id x10, SCT_ID_TID
  la x8, results
  slli x5, x10, 8
  add x8, x8, x5
"""


def init_registers(rng, out):
    for reg in DEST:
        out.append(f"  li {reg}, {rng.getrandbits(32) - (1 << 31)}")
        out.append(f"  xor {reg}, {reg}, x10")
    for n in range(16):
        out.append(f"  fcvt.s.w f{n}, {rng.choice(DEST)}")
        if n % 3 == 0:
            out.append(f"  fdiv.s f{n}, f{n}, f{(n + 5) % 16}")


def int_op(rng):
    rd, rs1, rs2 = rng.choice(DEST), rng.choice(SRC), rng.choice(SRC)
    kind = rng.random()
    if kind < 0.45:
        op = rng.choice(["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
                         "mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"])
        return [f"  {op} {rd}, {rs1}, {rs2}"]
    if kind < 0.8:
        op = rng.choice(["addi", "slti", "sltiu", "xori", "ori", "andi"])
        return [f"  {op} {rd}, {rs1}, {rng.randint(-2048, 2047)}"]
    if kind < 0.92:
        op = rng.choice(["slli", "srli", "srai"])
        return [f"  {op} {rd}, {rs1}, {rng.randint(0, 31)}"]
    return [f"  lui {rd}, {rng.randint(0, 0xFFFFF)}"]


def fp_op(rng):
    rd, a, b, c = (rng.choice(FREGS) for _ in range(4))
    rm = rng.choice(RMS)
    kind = rng.randint(0, 11)
    if kind == 0:
        return [f"  {rng.choice(['fadd.s', 'fsub.s', 'fmul.s', 'fdiv.s'])} {rd}, {a}, {b}, {rm}"]
    if kind == 1:
        return [f"  {rng.choice(['fmadd.s', 'fmsub.s', 'fnmsub.s', 'fnmadd.s'])} {rd}, {a}, {b}, {c}, {rm}"]
    if kind == 2:
        return [f"  fsqrt.s {rd}, {a}, {rm}"]
    if kind == 3:
        return [f"  {rng.choice(['fsgnj.s', 'fsgnjn.s', 'fsgnjx.s', 'fmin.s', 'fmax.s'])} {rd}, {a}, {b}"]
    if kind == 4:
        return [f"  {rng.choice(['fcvt.w.s', 'fcvt.wu.s'])} {rng.choice(DEST)}, {a}, {rm}"]
    if kind == 5:
        return [f"  {rng.choice(['fcvt.s.w', 'fcvt.s.wu'])} {rd}, {rng.choice(SRC)}, {rm}"]
    if kind == 6:
        return [f"  {rng.choice(['feq.s', 'flt.s', 'fle.s'])} {rng.choice(DEST)}, {a}, {b}"]
    if kind == 7:
        return [f"  fclass.s {rng.choice(DEST)}, {a}"]
    if kind == 8:
        return [f"  fmv.x.w {rng.choice(DEST)}, {a}", f"  fmv.w.x {rd}, {rng.choice(SRC)}"]
    if kind == 9:
        return [f"  fsrmi {rng.randint(0, 4)}"]
    if kind == 10:
        return [f"  fmadd.s {rd}, {a}, {b}, {c}"]
    return [f"  fadd.s {rd}, {a}, {b}"]


def mem_op(rng):
    # every thread stays inside its own 256-byte area at x8
    kind = rng.randint(0, 5)
    reg = rng.choice(DEST)
    if kind == 0:
        return [f"  sw {rng.choice(SRC)}, {4 * rng.randint(0, 63)}(x8)"]
    if kind == 1:
        return [f"  sh {rng.choice(SRC)}, {2 * rng.randint(0, 127)}(x8)"]
    if kind == 2:
        return [f"  sb {rng.choice(SRC)}, {rng.randint(0, 255)}(x8)"]
    if kind == 3:
        return [f"  {rng.choice(['lw'])} {reg}, {4 * rng.randint(0, 63)}(x8)"]
    if kind == 4:
        return [f"  {rng.choice(['lh', 'lhu'])} {reg}, {2 * rng.randint(0, 127)}(x8)"]
    return [f"  {rng.choice(['lb', 'lbu'])} {reg}, {rng.randint(0, 255)}(x8)",
            f"  fsw {rng.choice(FREGS)}, {4 * rng.randint(0, 63)}(x8)"]


class Labels:
    def __init__(self):
        self.count = 0
        self.barrier = 0

    def new(self):
        self.count += 1
        return f".L{self.count}"

    def new_barrier(self):
        # sibling and nested constructs that may be open together take distinct barriers
        self.barrier += 1
        return self.barrier - 1


def branch_block(rng, labels, depth, split=False):
    out = []
    for _ in range(rng.randint(2, 5) if depth == 0 else rng.randint(1, 3)):
        if depth == 0:
            labels.barrier = 0
        choice = rng.random()
        if choice < 0.5 or depth >= 2:
            out += int_op(rng)
        elif choice < 0.8 and split and rng.random() < 0.5:
            # each arm waits at its own cb.wait, and every thread continues after the releasing one
            barrier = labels.new_barrier()
            other, join = labels.new(), labels.new()
            out.append(f"  cb.add {barrier}")
            out.append(f"  andi x7, x10, {rng.choice([1, 3, 5, 6, 9])}")
            out.append(f"  {rng.choice(['beqz', 'bnez'])} x7, {other}")
            out += branch_block(rng, labels, depth + 1, split)
            out.append(f"  cb.wait {barrier}")
            out += branch_block(rng, labels, depth + 1, split)
            out.append(f"  j {join}")
            out.append(f"{other}:")
            out += branch_block(rng, labels, depth + 1, split)
            out.append(f"  cb.wait {barrier}")
            out += branch_block(rng, labels, depth + 1, split)
            out.append(f"{join}:")
        elif choice < 0.8:
            # if/else on a data-dependent condition, closed by a convergence barrier
            barrier = labels.new_barrier()
            other, join = labels.new(), labels.new()
            op = rng.choice(["beq", "bne", "blt", "bge", "bltu", "bgeu"])
            out.append(f"  cb.add {barrier}")
            out.append(f"  andi x7, x10, {rng.choice([1, 3, 5, 6, 9])}")
            out.append(f"  {op} x7, {rng.choice(['x0', 'x10', 'x7'])}, {other}")
            out += branch_block(rng, labels, depth + 1, split)
            out.append(f"  j {join}")
            out.append(f"{other}:")
            out += branch_block(rng, labels, depth + 1, split)
            out.append(f"{join}:")
            out.append(f"  cb.wait {barrier}")
        else:
            # loop with a trip count that depends on the thread
            barrier = labels.new_barrier()
            top = labels.new()
            out.append(f"  cb.add {barrier}")
            out.append(f"  andi x6, x10, {rng.choice([3, 7])}")
            out.append("  addi x6, x6, 1")
            out.append(f"{top}:")
            out += [line.replace("x6", "x5") for line in int_op(rng)]
            out.append("  addi x6, x6, -1")
            out.append(f"  bnez x6, {top}")
            out.append(f"  cb.wait {barrier}")
    return out


def store_registers(out):
    for index, reg in enumerate(DEST):
        out.append(f"  sw {reg}, {128 + 4 * index}(x8)")
    for n in range(16):
        out.append(f"  fsw f{n}, {192 + 4 * n}(x8)" if n < 16 else "")


def generate(mode, seed, count):
    rng = random.Random(seed * 1000 + sum(map(ord, mode)))
    out = [HEADER]
    if mode == "fma_random":
        return fma_random(rng)
    if mode == "fma_random_large":
        return "#define FMA_THREADS 1024\n" + fma_random(rng)
    init_registers(rng, out)
    labels = Labels()
    if mode == "int":
        for _ in range(count):
            out += int_op(rng)
    elif mode == "fp":
        for _ in range(count):
            out += fp_op(rng)
        out.append("  frcsr x5")
    elif mode == "mem":
        for _ in range(count):
            out += mem_op(rng) if rng.random() < 0.6 else int_op(rng)
    elif mode in ("branch", "branch_split"):
        for _ in range(count // 8):
            out += branch_block(rng, labels, 0, mode == "branch_split")
    else:
        raise SystemExit(f"unknown mode {mode}")
    store_registers(out)
    out.append("  exit")
    threads = rng.choice([32, 48, 64, 80])
    out.append("")
    out.append("  .bss")
    out.append("  .align 7")
    out.append("results:")
    out.append(f"  .space 256 * {threads}")
    out.append("")
    out.append(f"  sct_launch kernel, {seed}, {threads}, 32")
    out.append(f"  sct_expect_done {seed}, 0")
    # The ISA simulator runs threads alone, so it cannot follow a release from another cb.wait.
    if mode not in ("fp", "branch_split"):
        out.append("  sct_spike")
    return "\n".join(out) + "\n"


def fma_random(rng):
    """FMAs whose three sources are random registers; the FMA pipe must stay 85% busy."""
    lines = ["#include \"sct.inc\"", "", "#ifndef FMA_THREADS", "#define FMA_THREADS 256", "#endif", "",
             "  .section .text.kernel", "  .globl kernel", "kernel:", "  sct.id a0, SCT_ID_TID",
             "  fcvt.s.w f0, a0", "  li t0, 0x3F800000", "  fmv.w.x f1, t0"]
    for n in range(2, 16):
        lines.append(f"  fadd.s f{n}, f{n - 1}, f{n - 2}")
    lines += ["  li t1, 30", "perf_start:"]
    for index in range(32):
        rd = f"f{8 + index % 8}"
        a, b, c = (f"f{rng.randint(0, 15)}" for _ in range(3))
        lines.append(f"  fmadd.s {rd}, {a}, {b}, {c}")
    lines += ["  addi t1, t1, -1", "  bnez t1, perf_start", "perf_end:", "  la s0, results",
              "  slli t0, a0, 2", "  add s0, s0, t0", "  fsw f15, 0(s0)", "  exit", "", "  .bss", "  .align 7",
              "results:", "  .space 4 * FMA_THREADS", "", "  sct_launch kernel, 0, FMA_THREADS, 32",
              "  sct_expect_done 0, 0", "  sct_perf_fma perf_start, perf_end, 850"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", required=True, choices=["int", "fp", "mem", "branch", "branch_split", "fma_random", "fma_random_large"])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=160)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    with open(args.output, "w") as handle:
        handle.write(generate(args.mode, args.seed, args.count))


if __name__ == "__main__":
    main()
