#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import subprocess
import sys

sys.dont_write_bytecode = True
import kernels  # noqa: E402


def spike_binary():
    from riscv._utils import find_spike_executable
    return str(find_spike_executable())


def parse_dump(path):
    threads, warps, memory = {}, {}, {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "thread":
                regs = dict(p.split("=") for p in parts[3:])
                threads[(int(parts[1]), int(parts[2]))] = {k: int(v, 16) for k, v in regs.items()}
            elif parts[0] == "warp":
                warps[(int(parts[1]), int(parts[2]))] = int(parts[3].split("=")[1], 16)
            elif parts[0] == "mem":
                memory[int(parts[1], 16)] = int(parts[2], 16)
    return threads, warps, memory


def read_signature(path, base):
    words = {}
    with open(path) as handle:
        for index, line in enumerate(handle):
            words[base + 4 * index] = int(line.strip(), 16)
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kernel", help="kernel source (.S)")
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("--model-run", required=True, help="path of sct_model_run")
    args = parser.parse_args()

    name = os.path.splitext(os.path.basename(args.kernel))[0]
    out = os.path.join(args.build, "spike", name)
    elf = kernels.assemble(args.kernel, out)
    records = kernels.records(elf)
    if not any(r[0] == kernels.CFG_SPIKE for r in records):
        print(f"{name}: not marked for the ISA simulator check")
        print("TEST FAILED")
        return 1

    # REFERENCE MODEL
    dump = os.path.join(out, "model.dump")
    run = subprocess.run([args.model_run, elf, "--dump", dump], capture_output=True, text=True)
    if run.returncode != 0:
        print(run.stdout)
        print("TEST FAILED")
        return 1
    threads, warps, model_memory = parse_dump(dump)

    # PER-THREAD RUNS
    kernel_obj = kernels.assemble(args.kernel, out, spike=True)
    crt_obj = kernels.assemble(os.path.join(kernels.CASES, "spike_crt.S"), out, spike=True)
    spike = spike_binary()
    failures = 0
    written = {}
    jobs = []
    for rec in records:
        if rec[0] == kernels.CFG_LAUNCH:
            pc, cta, count, regs, smem, param = rec[1:7]
            jobs += [(pc, cta, count, param, tid) for tid in range(count)]

    def run_thread(job):
        pc, cta, count, param, tid = job
        folder = os.path.join(out, f"t{cta}_{tid}")
        os.makedirs(folder, exist_ok=True)
        ids = os.path.join(folder, "ids.S")
        with open(ids, "w") as handle:
            handle.write('  .section .sct_ids, "aw"\n')
            values = [tid % 32, tid, tid // 32, cta, count, param, (count + 31) // 32, pc]
            handle.write("  .word " + ", ".join(str(v) for v in values) + "\n")
        ids_obj = os.path.join(folder, "ids.o")
        subprocess.run([kernels.GCC, *kernels.ARCH, "-c", ids, "-o", ids_obj], check=True)
        thread_elf = os.path.join(folder, "thread.elf")
        kernels.link(thread_elf, [kernel_obj, crt_obj, ids_obj], entry="_start")
        signature = os.path.join(folder, "signature.txt")
        subprocess.run([spike, "--isa=rv32imaf", "-m0x80000000:0x10000000,0xFFFFF000:0x1000",
                        f"+signature={signature}", "+signature-granularity=4", thread_elf],
                       check=True, capture_output=True, timeout=20)
        return job, kernels.symbols(thread_elf), signature

    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count()) as pool:
        results = list(pool.map(run_thread, jobs))

    for (pc, cta, count, param, tid), symbols, signature in results:
        words = read_signature(signature, symbols["begin_signature"])
        dump_base = symbols["sct_spike_dump"]
        cause = words[dump_base + 260]
        if cause != 3:
            print(f"thread {cta}/{tid}: ended with mcause {cause} at {words[dump_base + 264]:08x}")
            failures += 1
            continue
        expected = threads.get((cta, tid))
        if expected is None:
            print(f"thread {cta}/{tid}: absent from the model's dump")
            failures += 1
            continue
        for reg, value in expected.items():
            number = int(reg[1:])
            offset = 4 * number if reg[0] == "x" else 128 + 4 * number
            got = words[dump_base + offset]
            if got != value:
                failures += 1
                if failures < 20:
                    print(f"thread {cta}/{tid}: {reg} simulator {got:08x} model {value:08x}")
        warp = (cta, tid // 32)
        written.setdefault(("fflags",) + warp, 0)
        written[("fflags",) + warp] |= words[dump_base + 256] & 0x1F
        for addr, value in words.items():
            if addr < dump_base:
                written.setdefault(("mem", addr), {})[tid + 65536 * cta] = value

    # MEMORY AND FLAGS
    data_start = kernels.symbols(elf)["__data_start"]
    image = kernels.section(elf, ".data")
    for key, value in written.items():
        if key[0] == "fflags":
            model_flags = warps.get((key[1], key[2]), 0) & 0x1F
            if model_flags != value:
                failures += 1
                print(f"warp {key[1]}/{key[2]}: fflags model {model_flags:02x}, OR of threads {value:02x}")
    initial = {}
    for index in range(0, len(image) - 3, 4):
        initial[data_start + index] = int.from_bytes(image[index:index + 4], "little")
    for key, per_thread in written.items():
        if key[0] != "mem":
            continue
        addr = key[1]
        before = initial.get(addr, 0)
        changed = {v for v in per_thread.values() if v != before}
        if len(changed) > 1:
            failures += 1
            print(f"word {addr:08x}: threads wrote different values {sorted(changed)}; kernel communicates")
            continue
        want = changed.pop() if changed else before
        got = model_memory.get(addr, before)
        if got != want:
            failures += 1
            if failures < 40:
                print(f"word {addr:08x}: model {got:08x}, simulator threads {want:08x}")
    for addr in model_memory:
        if ("mem", addr) not in written:
            failures += 1
            print(f"word {addr:08x}: written by the model outside the simulator's data region")
    print(f"{name}: {sum(1 for r in records if r[0] == 1)} launches checked thread by thread, {failures} mismatches")
    print("TEST PASSED" if failures == 0 else "TEST FAILED")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
