#!/usr/bin/env python3
import argparse
import glob
import os
import shlex
import subprocess
import sys
import time

# Runs of the one build: name, seed and harness options.
RUNS = [
    ("plain", "1", []),
    ("backpressure", "2", ["--backpressure", "0.6", "--jitter", "10"]),
    ("reset", "4", ["--reset-at", "500", "--backpressure", "0.7"]),
]

GATE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(GATE))
DV = os.path.join(ROOT, "dv")
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(DV, "tests"))
import kernels  # noqa: E402
import run_top  # noqa: E402


def run(cmd, log, cwd=None):
    """Exit code, seconds and peak memory in GB of cmd and the processes it waited for."""
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd)
        _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status), time.monotonic() - start, usage.ru_maxrss / 1024.0 / 1024.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, help="synthesized netlist of the Small build")
    parser.add_argument("--build", required=True, help="build folder, outside the repository")
    parser.add_argument("--kernel", default="gate_mix.S")
    parser.add_argument("--verilator", default="verilator", help="command that takes Verilator's options")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("cells", nargs="+", help="simulation models of the standard cells")
    args = parser.parse_args()

    netlist = os.path.abspath(args.netlist)
    if not os.path.isfile(netlist):
        sys.exit(f"gate-test: no netlist at {args.netlist}; synthesize the Small build first")
    out = os.path.abspath(args.build)
    os.makedirs(out, exist_ok=True)
    name = os.path.splitext(args.kernel)[0]
    support = run_top.build_support(os.path.join(out, "support"), args.jobs)
    elf = kernels.assemble(os.path.join(kernels.CASES, args.kernel), os.path.join(out, name))

    # HARNESS ON THE NETLIST
    # No probe or checker is bound, so the harness sees the top-level ports only.
    obj = os.path.join(out, "obj")
    os.makedirs(obj, exist_ok=True)
    macros = sorted(glob.glob(os.path.join(ROOT, "rtl", "common", "macros", "*.sv")))
    cflags = f"-std=c++17 -I{DV}/model -I{DV}/tb"
    cmd = [*shlex.split(args.verilator), "--cc", "--exe", "--build", "-j", str(args.jobs), "--x-initial", "unique",
           "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "sct_core", netlist,
           *[os.path.abspath(c) for c in args.cells], *macros, os.path.join(DV, "tb", "sct_tb_main.cpp"),
           support, "-CFLAGS", cflags, "--output-groups", "0",
           *[f for flag in run_top.MODEL_OPT for f in ("-MAKEFLAGS", flag)], "-Mdir", obj, "-o", "Vsct_tb"]
    log = os.path.join(out, "build.log")
    print(f"building the harness on {netlist}", flush=True)
    code, seconds, memory = run(cmd, log, cwd=ROOT)
    print(f"build: {seconds:.0f} s, peak memory {memory:.1f} GB", flush=True)
    if code != 0:
        print(f"gate-test: the build failed, see {log}")
        return 1

    # RUNS
    failed = 0
    for label, seed, options in RUNS:
        log = os.path.join(out, name, f"{label}.log")
        cmd = [os.path.join(obj, "Vsct_tb"), "--elf", elf, "--name", f"{name}_{label}", "--seed", seed,
               "--ports-only", *options, "+verilator+rand+reset+2", f"+verilator+seed+{int(seed) % 1000000 + 1}"]
        code, seconds, memory = run(cmd, log)
        with open(log) as handle:
            lines = handle.read().splitlines()
        for line in lines:
            if line.startswith(("summary:", "first failure:")):
                print(f"  {line}")
        passed = code == 0 and "TEST PASSED" in lines
        failed += 0 if passed else 1
        print(f"gate-test {name} {label} ({seconds:.0f} s, {memory:.1f} GB): {'PASS' if passed else 'FAIL, see ' + log}",
              flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
