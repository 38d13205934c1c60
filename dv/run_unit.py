#!/usr/bin/env python3
"""Build and run one unit testbench, honouring the known-issues list."""
import argparse
import pathlib
import subprocess
import sys

VERILATOR_FLAGS = [
    "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
]


def known_failures(path):
    names = set()
    for line in pathlib.Path(path).read_text().splitlines():
        if line.startswith("test "):
            names.add(line[5:].split(":", 1)[0].strip())
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--jobs", default="2")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--strict", action="store_true",
                        help="ignore the known-issues list and report a build failure as 3")
    args = parser.parse_args()

    name = f"unit-{args.unit}"
    source = pathlib.Path("dv/unit") / args.unit
    build = pathlib.Path(args.build) / args.unit
    vectors = build / "vectors"
    build.mkdir(parents=True, exist_ok=True)
    log = build / "run.log"

    passed = False
    built = True
    generator = source / "gen.py"
    steps = []
    if generator.exists():
        steps.append([sys.executable, str(generator), str(vectors)])
    steps.append(["verilator", *VERILATOR_FLAGS, "-j", args.jobs, "-f", str(source / "tb.f"),
                  "--top-module", f"tb_{args.unit}", "-Mdir", str(build / "obj"), "-o", "sim"])
    steps.append([str(build / "obj" / "sim"), "+verilator+rand+reset+2",
                  f"+verilator+seed+{args.seed}", f"+vectors={vectors}"])
    with open(log, "w") as out:
        for step in steps:
            result = subprocess.run(step, stdout=out, stderr=subprocess.STDOUT)
            if result.returncode != 0:
                built = step[0] != "verilator"
                break
        else:
            passed = "TEST PASSED" in log.read_text()

    if args.strict:
        print(f"{name}: {'PASS' if passed else 'FAIL' if built else 'BUILD ERROR'}")
        return 0 if passed else 1 if built else 3

    expected_fail = name in known_failures(args.known)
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
