#!/usr/bin/env python3
"""Prove a mutant of the table equivalent to the unmutated RTL with eqy.

The mutant is applied to a copy of its file in the build folder, never to the tree. Only a
finished proof passes: a failed or undecided partition, a missing tool or an unread log fails.
"""
import argparse
import csv
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run_mutants import locate  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mutant", required=True)
    parser.add_argument("--config", required=True, help="eqy file with @GATE@ for the mutated file")
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", default="2")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}
    row = rows[args.mutant]
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index, error = locate(lines, int(row["line"]), row["old"])
    if index is None:
        sys.exit(f"{args.mutant}: {row['file']}: {error}")
    lines[index] = lines[index].replace(row["old"], row["new"], 1)

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    gate = build / f"{args.mutant}_{pathlib.Path(row['file']).name}"
    gate.write_text("".join(lines))
    config = build / f"{args.mutant}.eqy"
    config.write_text(pathlib.Path(args.config).read_text().replace("@GATE@", str(gate)))

    log = build / f"{args.mutant}.log"
    with open(log, "w") as out:
        code = subprocess.run(["eqy", "-f", "-j", args.jobs, "-d", str(build / args.mutant), str(config)],
                              cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode
    text = log.read_text()
    partitions = text.count("Successfully proved equivalence of partition")
    proved = code == 0 and partitions > 0 and "Successfully proved designs equivalent" in text
    verdict = f"PROVED equivalent, {partitions} partitions" if proved else "NOT PROVED"
    print(f"{args.mutant}: {verdict} (eqy exit {code}, log {log})")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
