#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys

sys.dont_write_bytecode = True
import kernels  # noqa: E402

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ROOT = os.path.dirname(DV)
MODEL_SOURCES = ["sct_model.cpp", "sct_decode.cpp", "sct_fp.cpp", "sct_kernel.cpp"]
CXXFLAGS = ["-O2", "-std=c++17", "-Wall", "-Wextra"]


def run(cmd, log, cwd=None, timeout=None):
    with open(log, "w") as handle:
        return subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd, timeout=timeout).returncode


def build_tools(out):
    os.makedirs(out, exist_ok=True)
    model_dir = os.path.join(DV, "model")
    tb_dir = os.path.join(DV, "tb")
    model = [os.path.join(model_dir, s) for s in MODEL_SOURCES]
    tools = {
        "sct_model_run": [os.path.join(model_dir, "sct_model_run.cpp"), *model],
        "sct_fp_vectors": [os.path.join(model_dir, "sct_fp_vectors.cpp"), os.path.join(model_dir, "sct_fp.cpp")],
        "sct_lockstep_selftest": [os.path.join(tb_dir, "sct_lockstep_selftest.cpp"),
                                  os.path.join(tb_dir, "sct_tb_checker.cpp"),
                                  os.path.join(tb_dir, "sct_tb_slaves.cpp"), *model],
    }
    for name, sources in tools.items():
        cmd = ["g++", *CXXFLAGS, "-I", model_dir, "-I", tb_dir, "-o", os.path.join(out, name), *sources]
        if run(cmd, os.path.join(out, name + ".log")) != 0:
            sys.exit(f"build of {name} failed, see {out}/{name}.log")


def build_harness(out, build, jobs, filelist=None, coverage=False):
    obj = os.path.join(out, f"obj_{build}")
    tb = os.path.join(DV, "tb")
    flist = filelist or os.path.join(ROOT, "rtl", f"sct_{build}.f")
    cflags = f"-O2 -std=c++17 -I{os.path.join(DV, 'model')} -I{tb}"
    chk = os.path.join(ROOT, "rtl", "sct_chk.f")
    checkers = ["-F", chk] if filelist is None and os.path.exists(chk) else []
    if build == "large":
        cflags += " -DSCT_BUILD_LARGE"
    cov_dir = os.path.join(DV, "coverage")
    cov = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "500",
           os.path.join(cov_dir, "sct_cov_dump.sv"), os.path.join(cov_dir, "sct_cov_dump.cpp")] if coverage else []
    cmd = ["verilator", "--cc", "--exe", "--build", "-j", str(jobs), "--assert", "--x-initial", "unique",
           "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "sct_core",
           "-I" + os.path.join(ROOT, "rtl"), "-F" if filelist is None else "-f", flist, *checkers,
           os.path.join(tb, "sct_trace_probe.sv"), os.path.join(tb, "sct_ctx_probe.sv"),
           os.path.join(tb, "sct_tb_bind.sv"), *cov,
           os.path.join(tb, "sct_tb_main.cpp"), os.path.join(tb, "sct_tb_slaves.cpp"),
           os.path.join(tb, "sct_tb_checker.cpp"), *[os.path.join(DV, "model", s) for s in MODEL_SOURCES],
           "-CFLAGS", cflags, "-Mdir", obj, "-o", "Vsct_tb"]
    log = os.path.join(out, f"verilate_{build}.log")
    print(f"building the {build} harness", flush=True)
    if run(cmd, log) != 0:
        print(f"build of the {build} harness failed, see {log}")
        return None
    return os.path.join(obj, "Vsct_tb")


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = shlex.split(line)
            tests.append({"name": fields[0], "kernel": fields[1], "seed": fields[2], "options": fields[3:]})
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line.startswith("test ") and ":" in line:
                    name, reason = line[5:].split(":", 1)
                    known[name.strip()] = reason.strip()
    return known


def kernel_source(test, out):
    kernel = test["kernel"]
    if kernel.startswith("gen:"):
        mode = kernel.split(":", 1)[1]
        source = os.path.join(out, "gen", f"{test['name']}.S")
        os.makedirs(os.path.dirname(source), exist_ok=True)
        subprocess.run([sys.executable, os.path.join(DV, "tests", "gen_kernel.py"), "--mode", mode,
                        "--seed", test["seed"], "-o", source], check=True)
        return source
    return os.path.join(kernels.CASES, kernel)


def run_test(test, build, out, harness, tools, coverage=False):
    """Returns (passed, detail)."""
    name = test["name"]
    folder = os.path.join(out, build, name)
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "run.log")
    kernel = test["kernel"]
    options = [o for o in test["options"] if not o.startswith("@")]
    timeout = 900
    if kernel == "model:fp":
        cmd = [sys.executable, os.path.join(DV, "model", "check_fp.py"), "--model",
               os.path.join(tools, "sct_fp_vectors"), "--seed", test["seed"], *options]
    elif kernel.startswith("spike:"):
        source = kernel_source(dict(test, kernel=kernel.split(":", 1)[1]), out)
        cmd = [sys.executable, os.path.join(DV, "tests", "spike_check.py"), source, "--build", folder,
               "--model-run", os.path.join(tools, "sct_model_run")]
    elif kernel.startswith("selftest:"):
        elf = kernels.assemble(kernel_source(dict(test, kernel=kernel.split(":", 1)[1]), out), folder)
        cmd = [os.path.join(tools, "sct_lockstep_selftest"), elf]
    elif kernel.startswith("model:"):
        elf = kernels.assemble(kernel_source(dict(test, kernel=kernel.split(":", 1)[1]), out), folder)
        cmd = [os.path.join(tools, "sct_model_run"), elf, "--build", build]
    else:
        if harness is None:
            return False, "harness not built"
        try:
            elf = kernels.assemble(kernel_source(test, out), folder)
        except subprocess.CalledProcessError:
            return False, "kernel does not assemble"
        cmd = [harness, "--elf", elf, "--name", name, "--seed", test["seed"], *options,
               "+verilator+rand+reset+2", f"+verilator+seed+{int(test['seed']) % 1000000 + 1}"]
        if coverage:
            cmd.append("+verilator+coverage+file+" + os.path.join(folder, "coverage.dat"))
    try:
        code = run(cmd, log, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"timed out after {timeout} s"
    with open(log) as handle:
        lines = handle.read().splitlines()
    passed = code == 0 and "TEST PASSED" in lines
    detail = ""
    for line in lines:
        if line.startswith(("first failure:", "perf:", "ERROR", "%Error")):
            detail = line if not detail or line.startswith("first failure:") else detail
    perf = [line for line in lines if line.startswith("perf:")]
    return passed, "; ".join(perf) if passed and perf else detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="build folder, outside the repository")
    parser.add_argument("--builds", default="small", help="comma-separated: small, large")
    parser.add_argument("--list", default=os.path.join(DV, "tests", "top.list"))
    parser.add_argument("--known", default=os.path.join(DV, "known_issues.txt"))
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--reuse", action="store_true", help="reuse a harness already built in --build")
    parser.add_argument("--filelist", help="file list used instead of rtl/sct_<build>.f")
    parser.add_argument("--coverage", action="store_true", help="build with line, branch and cover-point coverage")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    out = os.path.abspath(args.build)
    tools = os.path.join(out, "tools")
    build_tools(tools)
    tests = read_list(args.list)
    if args.only:
        wanted = set(args.only.split(","))
        tests = [t for t in tests if t["name"] in wanted]
    known = read_known(args.known)

    passed = failed = expected = unexpected = 0
    for build in args.builds.split(","):
        selected = [t for t in tests if not any(o.startswith("@") for o in t["options"]) or f"@{build}" in t["options"]]
        needs_core = any(not t["kernel"].startswith(("model:", "spike:", "selftest:")) for t in selected)
        existing = os.path.join(out, f"obj_{build}", "Vsct_tb")
        if args.reuse and os.path.exists(existing):
            harness = existing
        else:
            harness = build_harness(out, build, args.jobs, args.filelist, args.coverage) if needs_core else None
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {pool.submit(run_test, t, build, out, harness, tools, args.coverage): t for t in selected}
            for future in concurrent.futures.as_completed(futures):
                test = futures[future]
                name = test["name"]
                ok, detail = future.result()
                label = f"{build}/{name}"
                if name in known:
                    if ok:
                        unexpected += 1
                        print(f"XPASS {label}: passes but is listed as a known issue ({known[name]})", flush=True)
                    else:
                        expected += 1
                        print(f"XFAIL {label}: {known[name]} [{detail}]", flush=True)
                elif ok:
                    passed += 1
                    print(f"PASS  {label} {detail}".rstrip(), flush=True)
                else:
                    failed += 1
                    print(f"FAIL  {label}: {detail}", flush=True)
    print(f"{expected} known issues failed as expected, {unexpected} passed unexpectedly")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
