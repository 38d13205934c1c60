#!/usr/bin/env python3
"""Build and run one unit testbench, honouring the known-issues list."""
import argparse
import pathlib
import subprocess
import sys

sys.dont_write_bytecode = True
import known_issues  # noqa: E402
import seeded_build  # noqa: E402

VERILATOR_FLAGS = [
    "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
# Building these testbenches at -Os costs more than their runs gain from it, so they are compiled
# at -O0. The others keep the default -Os of the generated makefile.
QUICK_BUILD_UNITS = {"decode", "l1d", "sched"}
QUICK_BUILD_OPT = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--jobs", default="2")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--coverage", action="store_true", help="count lines, branches and cover points")
    parser.add_argument("--seed-build", help="build folder of this script on another tree whose testbench is copied "
                        "and recompiled where the sources differ")
    parser.add_argument("--seed-root", help="tree that the seed was built from")
    parser.add_argument("--strict", action="store_true",
                        help="ignore the known-issues list and report a build failure as 3")
    args = parser.parse_args()

    name = f"unit-{args.unit}"
    source = pathlib.Path("dv/unit") / args.unit
    build = pathlib.Path(args.build) / args.unit
    vectors = build / "vectors"
    build.mkdir(parents=True, exist_ok=True)
    log = build / "run.log"
    coverage = build / "coverage.dat"
    coverage.unlink(missing_ok=True)

    passed = False
    built = True
    generator = source / "gen.py"
    steps = []
    if generator.exists():
        steps.append([sys.executable, str(generator), str(vectors)])
    # The generated files are compiled one by one, so that a build seeded from this one recompiles
    # only the files that its change touched. A seeded build runs make itself.
    make_opt = QUICK_BUILD_OPT if args.unit in QUICK_BUILD_UNITS else []
    flags = [*VERILATOR_FLAGS, *(COVERAGE_FLAGS if args.coverage else []), "--output-groups", "0",
             *[f for flag in make_opt for f in ("-MAKEFLAGS", flag)]]
    if args.seed_build:
        flags = [flag for flag in flags if flag != "--binary"] + ["--main", "--exe"]
    verilate = ["verilator", *flags, "-j", args.jobs, "-f", str(source / "tb.f"), "--top-module", f"tb_{args.unit}",
                "-o", "sim"]
    steps.append(verilate if args.seed_build else [*verilate, "-Mdir", str(build / "obj")])
    steps.append([str(build / "obj" / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}",
                  f"+vectors={vectors}", f"+verilator+coverage+file+{coverage}"])
    with open(log, "w") as out:
        for step in steps:
            if step is verilate:
                # Only what the change touched is compiled again, in a copy of the seed's build folder.
                seed = pathlib.Path(args.seed_build).resolve() / args.unit / "obj"
                if not seed.is_dir():
                    out.write(f"no seed build in {seed}\n")
                    built = False
                    break
                code = seeded_build.build(step, str((build / "obj").resolve()), str(seed),
                                          str(pathlib.Path(args.seed_root).resolve()), str(pathlib.Path.cwd()),
                                          ["-f", f"Vtb_{args.unit}.mk", "-j", args.jobs, *make_opt, "sim"],
                                          str(build / "build.log"))
                out.write((build / "build.log").read_text())
                result = subprocess.CompletedProcess(step, code)
            else:
                result = subprocess.run(step, stdout=out, stderr=subprocess.STDOUT)
            if result.returncode != 0:
                built = step[0] != "verilator"
                break
        else:
            passed = "TEST PASSED" in log.read_text()

    if args.strict:
        print(f"{name}: {'PASS' if passed else 'FAIL' if built else 'BUILD ERROR'}")
        return 0 if passed else 1 if built else 3

    expected_fail = name in known_issues.tests(args.known)
    if passed and expected_fail:
        print(f"{name}: PASS (listed as a known issue; remove it from the list)")
    elif passed:
        print(f"{name}: PASS")
    elif expected_fail:
        print(f"{name}: FAIL (known issue)")
    else:
        print(f"{name}: FAIL, see {log}")
        print("".join(log.read_text().splitlines(keepends=True)[-30:]))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
