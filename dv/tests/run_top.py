#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import threading
import time

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ROOT = os.path.dirname(DV)
sys.dont_write_bytecode = True
sys.path.insert(0, DV)
import kernels  # noqa: E402
import known_issues  # noqa: E402
import seeded_build  # noqa: E402

OFF_CORE = ("model:", "spike:", "selftest:")
BUILD_FREE = ("model:fp", "spike:", "selftest:")
MODEL_SOURCES = ["sct_model.cpp", "sct_decode.cpp", "sct_fp.cpp", "sct_mma.cpp", "sct_kernel.cpp"]
CXXFLAGS = ["-O2", "-std=c++17", "-Wall", "-Wextra"]


def run(cmd, log, cwd=None, timeout=None, stop_early=False):
    """Exit code of cmd, its output in log. With stop_early, the first error line ends the run."""
    with open(log, "w") as handle:
        if not stop_early:
            return subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd, timeout=timeout).returncode
        process = subprocess.Popen(["stdbuf", "-oL", *cmd], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   cwd=cwd, text=True)
        expired = threading.Event()
        timer = threading.Timer(timeout or 1e9, lambda: (expired.set(), process.kill()))
        timer.start()
        stopped = False
        for line in process.stdout:
            handle.write(line)
            if line.startswith(("ERROR", "%Error")):
                stopped = True
                process.kill()
                handle.write("TEST FAILED (stopped at the first error)\n")
                break
        process.stdout.close()
        code = process.wait()
        timer.cancel()
        if expired.is_set() and not stopped:
            raise subprocess.TimeoutExpired(cmd, timeout)
        return 1 if stopped else code


# SUPPORT OBJECTS
# The model, checker and slaves do not depend on the RTL, so they are compiled once and linked
# into the tools and into every harness build.
SUPPORT_SOURCES = [os.path.join(DV, "model", s) for s in MODEL_SOURCES] + \
    [os.path.join(DV, "tb", s) for s in ("sct_tb_checker.cpp", "sct_tb_slaves.cpp")]


def build_support(out, jobs):
    os.makedirs(out, exist_ok=True)
    library = os.path.join(out, "libsct_tb.a")
    flags = [*CXXFLAGS, "-I", os.path.join(DV, "model"), "-I", os.path.join(DV, "tb")]
    objects = [os.path.join(out, os.path.basename(s)[:-4] + ".o") for s in SUPPORT_SOURCES]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        codes = list(pool.map(lambda pair: run(["g++", *flags, "-c", pair[0], "-o", pair[1]], pair[1] + ".log"),
                              zip(SUPPORT_SOURCES, objects)))
    for source, code in zip(SUPPORT_SOURCES, codes):
        if code != 0:
            sys.exit(f"build of {os.path.basename(source)} failed, see {out}")
    if os.path.exists(library):
        os.remove(library)
    subprocess.run(["ar", "rcs", library, *objects], check=True)
    return library


def build_tools(out, support):
    os.makedirs(out, exist_ok=True)
    model_dir = os.path.join(DV, "model")
    tb_dir = os.path.join(DV, "tb")
    library = os.path.join(support, "libsct_tb.a")
    tools = {
        "sct_model_run": os.path.join(model_dir, "sct_model_run.cpp"),
        "sct_fp_vectors": os.path.join(model_dir, "sct_fp_vectors.cpp"),
        "sct_lockstep_selftest": os.path.join(tb_dir, "sct_lockstep_selftest.cpp"),
    }
    for name, source in tools.items():
        cmd = ["g++", *CXXFLAGS, "-I", model_dir, "-I", tb_dir, "-o", os.path.join(out, name), source, library]
        if run(cmd, os.path.join(out, name + ".log")) != 0:
            sys.exit(f"build of {name} failed, see {out}/{name}.log")


# The generated model is compiled at -O1 and its start-up code at -O0, because a build costs far
# more than the tests run on it. Its files are compiled one by one, so that a compiler cache
# (OBJCACHE) serves every file that a mutation did not change.
MODEL_OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]


def build_harness(out, build, jobs, support, filelist=None, coverage=False, verilator="verilator", seed=None):
    # Sources are named relative to the tree, so the generated code is the same in every copy.
    obj = os.path.join(out, f"obj_{build}")
    os.makedirs(obj, exist_ok=True)
    tb = os.path.join("dv", "tb")
    flist = os.path.relpath(filelist, ROOT) if filelist else os.path.join("rtl", f"sct_{build}.f")
    from_obj = os.path.relpath(DV, obj)
    cflags = f"-std=c++17 -I{from_obj}/model -I{from_obj}/tb"
    checkers = ["-F", os.path.join("rtl", "sct_chk.f")] if filelist is None else []
    if build == "large":
        cflags += " -DSCT_BUILD_LARGE"
    cov = ["--coverage-line", "--coverage-user", "dv/coverage/sct_cov_dump.sv",
           "dv/coverage/sct_cov_dump.cpp"] if coverage else []
    cmd = [*shlex.split(verilator), "--cc", "--exe", "--build", "-j", str(jobs), "--assert", "--x-initial", "unique",
           "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "sct_core",
           "-Irtl", "-F" if filelist is None else "-f", flist, *checkers,
           os.path.join(tb, "sct_trace_probe.sv"), os.path.join(tb, "sct_ctx_probe.sv"),
           os.path.join(tb, "sct_smem_probe.sv"),
           os.path.join(tb, "sct_tb_bind.sv"), *cov, os.path.join(tb, "sct_tb_main.cpp"),
           os.path.join(support, "libsct_tb.a"), "-CFLAGS", cflags, "--output-groups", "0",
           *[f for flag in MODEL_OPT for f in ("-MAKEFLAGS", flag)], "-Mdir", obj, "-o", "Vsct_tb"]
    log = os.path.join(out, f"verilate_{build}.log")
    # The generated makefile does not list the support library as a prerequisite of the link,
    # so the old binary is removed to relink it after a change of the checker or the model.
    binary = os.path.join(obj, "Vsct_tb")
    if os.path.exists(binary):
        os.remove(binary)
    print(f"building the {build} harness", flush=True)
    if seed:
        # Only what the change touched is compiled again, in a copy of the seed's build folder.
        base, base_root = seed
        verilate = [arg for arg in cmd[:cmd.index("-Mdir")] if arg != "--build"] + ["-o", "Vsct_tb"]
        make = ["-f", "Vsct_core.mk", "-j", str(jobs), *MODEL_OPT, "Vsct_tb"]
        code = seeded_build.build(verilate, obj, os.path.join(base, f"obj_{build}"), base_root, ROOT, make, log)
    else:
        code = run(cmd, log, cwd=ROOT)
    if code != 0:
        print(f"build of the {build} harness failed, see {log}")
        return None
    return binary


# RUN TIMES
# Seconds per build and test from an earlier run, written by --write-times. A test without a
# time on its build takes its time on the other build, and a new test is taken as longer than
# any, so that it never ends the step alone.
TIMES = os.path.join(DV, "tests", "run_times.txt")
UNTIMED = float("inf")


def read_times(path):
    times = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 3:
                    times[(fields[0], fields[1])] = float(fields[2])
    return times


def write_times(path, results):
    times = read_times(path)
    times.update({(build, name): seconds for build, name, _ok, _detail, seconds in results})
    with open(path, "w") as handle:
        handle.write("# Run seconds per build and test, written by dv/tests/run_top.py --write-times\n")
        for (build, name), seconds in sorted(times.items(), key=lambda item: (-item[1], item[0])):
            handle.write(f"{build:<6} {name:<40} {seconds:8.1f}\n")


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


def run_test(test, build, out, harness, tools, coverage=False, stop_early=False):
    """Returns (passed, detail, seconds)."""
    start = time.monotonic()
    passed, detail = run_one(test, build, out, harness, tools, coverage, stop_early)
    return passed, detail, time.monotonic() - start


def run_one(test, build, out, harness, tools, coverage, stop_early):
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
        code = run(cmd, log, timeout=timeout, stop_early=stop_early and cmd[0] == harness)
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
    parser.add_argument("--support", help="support objects already built by build_support")
    parser.add_argument("--seed", help="build folder of this script on another tree whose harness is copied and "
                        "recompiled where the sources differ")
    parser.add_argument("--seed-root", help="tree that the seed was built from")
    parser.add_argument("--stop-early", action="store_true", help="end a harness run at its first error")
    parser.add_argument("--verilator", default="verilator", help="command that takes Verilator's options")
    parser.add_argument("--times", default=TIMES, help="run times that order the tests, longest first")
    parser.add_argument("--write-times", help="file to update with the run times of this run")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    out = os.path.abspath(args.build)
    tests = read_list(args.list)
    if args.only:
        wanted = set(args.only.split(","))
        unknown = sorted(wanted - {t["name"] for t in tests})
        if unknown:
            sys.exit(f"not in {args.list}: {', '.join(unknown)}")
        tests = [t for t in tests if t["name"] in wanted]
    known = known_issues.tests(args.known) if os.path.exists(args.known) else {}
    support = os.path.abspath(args.support) if args.support else os.path.join(out, "support")
    if not args.support:
        build_support(support, args.jobs)
    tools = os.path.join(out, "tools")
    if any(t["kernel"].startswith(OFF_CORE) for t in tests):
        build_tools(tools, support)

    # PLAN
    # Spike, self-test and floating-point checks do not read the build, so they run once.
    plan = []
    done_off_core = set()
    for build in args.builds.split(","):
        selected = [t for t in tests if not any(o.startswith("@") for o in t["options"]) or f"@{build}" in t["options"]]
        selected = [t for t in selected if not (t["kernel"].startswith(BUILD_FREE) and t["name"] in done_off_core)]
        done_off_core |= {t["name"] for t in selected if t["kernel"].startswith(BUILD_FREE)}
        plan += [(build, t) for t in selected]
    times = read_times(args.times)
    by_name = {name: seconds for (_build, name), seconds in sorted(times.items())}
    plan.sort(key=lambda item: -times.get((item[0], item[1]["name"]), by_name.get(item[1]["name"], UNTIMED)))

    # HARNESS BUILDS
    # Both builds compile at once, and every test starts as soon as its harness is ready, so the
    # longest runs of one build overlap the compile of the other.
    harnesses = {}
    ready = threading.Condition()

    def make_harness(build):
        existing = os.path.join(out, f"obj_{build}", "Vsct_tb")
        harness = None
        try:
            if args.reuse and os.path.exists(existing):
                harness = existing
            elif any(b == build and not t["kernel"].startswith(OFF_CORE) for b, t in plan):
                seed = (os.path.abspath(args.seed), os.path.abspath(args.seed_root)) if args.seed else None
                harness = build_harness(out, build, args.jobs, support, args.filelist, args.coverage, args.verilator,
                                        seed)
        finally:
            with ready:
                harnesses[build] = harness
                ready.notify_all()

    builders = [threading.Thread(target=make_harness, args=(build,)) for build in args.builds.split(",")]
    for thread in builders:
        thread.start()

    # RUNS
    # The longest runs of the last timing go first, so that the end of the step is not one long
    # test on one core. A test that needs a harness waits for its build only.
    pending = list(plan)
    results = []

    def next_test():
        with ready:
            while pending:
                for index, (build, test) in enumerate(pending):
                    if build in harnesses or test["kernel"].startswith(OFF_CORE):
                        return pending.pop(index)
                ready.wait()
        return None

    passed = failed = expected = unexpected = 0

    def report(build, name, ok, detail, seconds):
        nonlocal passed, failed, expected, unexpected
        label = f"{build}/{name} ({seconds:.0f} s)"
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

    def worker():
        while (item := next_test()) is not None:
            build, test = item
            try:
                ok, detail, seconds = run_test(test, build, out, harnesses.get(build), tools, args.coverage,
                                               args.stop_early)
            except Exception as error:  # a runner fault fails its test, never drops it
                ok, detail, seconds = False, f"runner error: {error!r}", 0.0
            with ready:
                results.append((build, test["name"], ok, detail, seconds))
                report(build, test["name"], ok, detail, seconds)

    workers = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in workers:
        thread.start()
    for thread in workers + builders:
        thread.join()
    if args.write_times:
        write_times(args.write_times, results)
    print(f"{expected} known issues failed as expected, {unexpected} passed unexpectedly")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
