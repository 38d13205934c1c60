#!/usr/bin/env python3
"""Apply each mutant of the table that is in CI to a copy of the tree and run its test.

A mutant is killed when its test fails or hits the cycle watchdog. A build error is not a
kill. A survivor fails the run unless its note waives it or gives its equivalence proof.
"""
import argparse
import csv
import pathlib
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "Makefile", "tools"]


def run_test(tree, test, jobs):
    kind, _, name = test.partition(":")
    if kind == "unit":
        command = [sys.executable, "dv/run_unit.py", "--unit", name, "--build", "build/unit",
                   "--known", "dv/known_issues.txt", "--jobs", jobs, "--strict"]
    elif kind == "top":
        command = [sys.executable, "dv/tests/run_top.py", "--build", "build/top", "--known",
                   "dv/known_issues.txt", "--jobs", jobs, "--only", name, "--strict"]
    else:
        raise SystemExit(f"unknown test kind in '{test}'")
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", default="2")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t")]

    failures = 0
    ran = 0
    for row in rows:
        if row["in_ci"] != "yes":
            continue
        ran += 1
        tree = pathlib.Path(args.build) / row["id"]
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
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            print(f"{row['id']}: ERROR, line {row['file']}:{row['line']} no longer holds the drawn text")
            failures += 1
            continue
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        target.write_text("".join(lines))

        code, output = run_test(tree, row["test"], args.jobs)
        note = row["note"]
        if code == 3:
            print(f"{row['id']}: BUILD ERROR (not a kill)")
            failures += 1
        elif code != 0:
            print(f"{row['id']}: killed by {row['test']}")
        elif note.startswith(("waived:", "equivalent:")):
            print(f"{row['id']}: survived, {note}")
        else:
            print(f"{row['id']}: SURVIVED {row['test']}")
            print(output[-2000:])
            failures += 1

    print(f"mutants: {ran} run, {failures} not killed or not runnable")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
