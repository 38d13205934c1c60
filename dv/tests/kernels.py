import os
import struct
import subprocess

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases")
GCC = "riscv64-unknown-elf-gcc"
ARCH = ["-march=rv32imaf", "-mabi=ilp32f"]

CFG_LAUNCH = 1
CFG_PHASE = 2
CFG_SPIKE = 14


def assemble(source, out_dir, spike=False, defines=()):
    """Assemble and link one kernel; returns the ELF path."""
    os.makedirs(out_dir, exist_ok=True)
    stem = os.path.splitext(os.path.basename(source))[0]
    flags = [f"-D{d}" for d in defines]
    if spike:
        stem += ".spike"
        flags.append("-DSCT_SPIKE")
    obj = os.path.join(out_dir, stem + ".o")
    subprocess.run([GCC, *ARCH, "-c", "-I", CASES, *flags, source, "-o", obj], check=True)
    if spike:
        return obj
    elf = os.path.join(out_dir, stem + ".elf")
    link(elf, [obj])
    return elf


def link(elf, objects, entry="kernel"):
    subprocess.run([GCC, *ARCH, "-nostdlib", "-nostartfiles", "-Wl,--no-warn-rwx-segments", f"-Wl,-e,{entry}",
                    "-T", os.path.join(CASES, "sct.ld"), *objects, "-o", elf], check=True)


def section(elf, name):
    """Raw bytes of one section."""
    dump = elf + "." + name.strip(".") + ".bin"
    if os.path.exists(dump):
        os.remove(dump)
    subprocess.run(["riscv64-unknown-elf-objcopy", "--dump-section", f"{name}={dump}", elf, os.devnull],
                   capture_output=True)
    if not os.path.exists(dump):
        return b""
    with open(dump, "rb") as handle:
        return handle.read()


def records(elf):
    data = section(elf, ".sct_cfg")
    return [struct.unpack_from("<8I", data, off) for off in range(0, len(data) - 31, 32)]


def symbols(elf):
    out = subprocess.run(["riscv64-unknown-elf-nm", elf], check=True, capture_output=True, text=True).stdout
    table = {}
    for line in out.splitlines():
        parts = line.split()
        if len(parts) == 3:
            table[parts[2]] = int(parts[0], 16)
    return table
