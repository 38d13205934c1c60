#!/usr/bin/env python3
"""Apply each mutant of the table that is in CI to a copy of the tree and run its test.

A mutant is killed when its test fails or hits the cycle watchdog. A build error is not a
kill. A survivor fails the run unless its note waives it or gives its equivalence proof, or
the known-issues list names it as a survivor that still needs a test.
"""
import argparse
import concurrent.futures
import csv
import pathlib
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "Makefile", "tools"]


def run_test(tree, test, jobs):
    """Exit code of the test on the mutated tree: 0 pass, 1 fail, 3 build error."""
    kind, _, name = test.partition(":")
    if kind == "unit":
        command = [sys.executable, "dv/run_unit.py", "--unit", name, "--build", "build/unit",
                   "--known", "dv/known_issues.txt", "--jobs", jobs, "--strict"]
    elif kind == "top":
        command = [sys.executable, "dv/tests/run_top.py", "--build", "build/top", "--known",
                   "/dev/null", "--only", name, "-j", jobs]
    else:
        raise SystemExit(f"unknown test kind in '{test}'")
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    output = result.stdout + result.stderr
    if kind == "top" and "harness failed" in output:
        return 3, output
    return result.returncode, output


def locate(lines, number, text):
    """Index of the drawn line: at its number, or the nearest line with the same text."""
    matches = [i for i, line in enumerate(lines) if line.strip() == text]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i - (number - 1)))


def listed_survivors(path):
    """Mutants named in the known-issues list as surviving, with their reasons."""
    listed = {}
    for line in pathlib.Path(path).read_text().splitlines():
        if line.startswith("mutant "):
            name, _, reason = line[7:].partition(":")
            listed[name.strip()] = reason.strip()
    return listed


def run_mutant(row, build, jobs):
    tree = pathlib.Path(build) / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for item in COPY:
        source = pathlib.Path(item)
        if source.is_dir():
            shutil.copytree(source, tree / item)
        else:
            shutil.copy2(source, tree / item)

    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]), row["old"])
    if index is None:
        return False, f"{row['id']}: ERROR, {row['file']} no longer holds the drawn line"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    code, output = run_test(tree, row["test"], jobs)
    note = row["note"]
    if code == 3:
        return False, f"{row['id']}: BUILD ERROR (not a kill)"
    if code != 0:
        return True, f"{row['id']}: killed by {row['test']}"
    if note.startswith(("waived:", "equivalent:")):
        return True, f"{row['id']}: survived, {note}"
    return False, f"{row['id']}: SURVIVED {row['test']}\n{output[-2000:]}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", default="2")
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--known", default="dv/known_issues.txt")
    args = parser.parse_args()
    listed = listed_survivors(args.known)

    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["in_ci"] == "yes"]

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        results = pool.map(lambda row: run_mutant(row, args.build, args.jobs), rows)
        for row, (ok, message) in zip(rows, results):
            name = row["id"]
            if name in listed and not ok and "SURVIVED" in message:
                print(f"{name}: SURVIVED {row['test']} (known issue: {listed[name]})", flush=True)
                continue
            if name in listed and ok:
                message += " (listed as a known issue; remove it from the list)"
            print(message, flush=True)
            failures += 0 if ok else 1

    print(f"mutants: {len(rows)} run, {failures} not killed or not runnable")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
