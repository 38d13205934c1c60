#!/usr/bin/env python3
"""Draw mutant lines from the units' RTL with shuf and append them to the table.

Rows already in the table are kept; a later draw only adds rows.
"""
import argparse
import csv
import pathlib
import re
import subprocess

# Fixed operator list, tried in this order on the drawn line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case)\b|valid|ready|state|busy|hold|stall|grant|sel|pending|"
                     r"free|full|empty|alloc|issue|retire|wake|refuse|accept|abort|last")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|import|module|endmodule|localparam|parameter|typedef|"
                  r"input|output|logic\s|assert|cover|assume|end|begin|else\s*$)")
FIELDS = ["id", "unit", "file", "line", "old", "new", "test", "kind", "in_ci", "note"]


def mutate(text):
    for old, new in OPERATORS:
        if old == "!" and ("!=" in text or "!" not in text):
            continue
        if old in text:
            return text.replace(old, new, 1)
    return None


def candidates(units):
    control, data = [], []
    for unit in units:
        for path in sorted(pathlib.Path("rtl", unit).glob("*.sv")):
            if path.name.endswith("_chk.sv"):
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or mutate(text) is None:
                    continue
                entry = f"{unit}\t{path}\t{number}"
                (control if CONTROL.search(text) else data).append(entry)
    return control, data


def shuf(lines, count, seed):
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="scoter")
    parser.add_argument("--tests", nargs="*", default=[],
                        help="unit=test or file=test pairs naming the test that runs the mutants")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = []
    if table.exists():
        with open(table) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    tests = dict(pair.split("=", 1) for pair in args.tests)

    control, data = candidates(args.units)
    control = [c for c in control if tuple(c.split("\t")[1:]) not in taken]
    data = [d for d in data if tuple(d.split("\t")[1:]) not in taken]
    half = args.count // 2
    drawn = [("control", e) for e in shuf(control, half, args.seed)]
    drawn += [("data", e) for e in shuf(data, args.count - half, args.seed)]

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind, entry in drawn:
        unit, file, line = entry.split("\t")
        old = pathlib.Path(file).read_text().splitlines()[int(line) - 1]
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": file, "line": line,
            "old": old.strip(), "new": mutate(old).strip(),
            "test": tests.get(file, tests.get(unit, "")),
            "kind": kind, "in_ci": "no", "note": "",
        })
        next_id += 1

    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
