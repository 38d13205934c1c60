#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

PATH_LINE = re.compile(
    r"^\s+-?[\d.]+\s+-?[\d.]+\s+[\^v]?\s*(\d+\s+[\d.]+\s+[\d.]+\s+)?\S.*$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+), .*$")
FIXED_LINES = (
    re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$"),
    re.compile(r"^\s+-?[\d.]+\s+(arrival at .*|required)$"),
)
SLACK_LINE = re.compile(r"^\s+(-?[\d.]+)\s+slack \((met|violated|VIOLATED)\)$")


def fail(message):
    sys.exit(f"synth report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text().splitlines()


def unit_of(instance):
    if instance == "top":
        return "sct_core"
    return "sct_" + re.sub(r"^(g_part\[\d+\]\.)?u_", "", instance)


def parse_paths(lines):
    """Paths as (section, start, end, levels, slack); section None before the first unit."""
    paths = []
    section = None
    current = None
    for number, line in enumerate(lines, 1):
        if line.startswith("### unit "):
            section = line[len("### unit "):]
            continue
        if not line.strip() or line.strip() == "no path is named":
            continue
        match = ENDPOINT.match(line)
        if match:
            current = {"section": section, "end": match[1], "levels": 0}
            continue
        if current is None:
            fail(f"paths line {number} outside a path: {line}")
        match = STARTPOINT.match(line)
        if match:
            current["start"] = match[1]
            continue
        match = SLACK_LINE.match(line)
        if match:
            paths.append((section, current.get("start", "?"), current["end"],
                          current["levels"], float(match[1])))
            current = None
            continue
        if any(pattern.match(line) for pattern in FIXED_LINES):
            continue
        if PATH_LINE.match(line):
            # A cell arc, except the launching register's clock to output.
            if " -> " in line and not re.search(r"/(CLK|clk) -> ", line):
                current["levels"] += 1
            continue
        fail(f"paths line {number} not understood: {line}")
    if current is not None:
        fail("paths report ends inside a path")
    return paths


def main():
    out = Path(sys.argv[1])
    build = sys.argv[2]

    worst_lines = read(out / "worst.txt")
    match = re.match(r"^worst slack (-?[\d.]+|none)$", worst_lines[0]) if worst_lines else None
    if not match or len(worst_lines) != 1 or match[1] == "none":
        fail("worst.txt not understood")
    worst = float(match[1])

    cells = defaultdict(int)
    area = defaultdict(float)
    flops = defaultdict(int)
    macros = defaultdict(int)
    macro_area = {}
    barrier = None
    for number, line in enumerate(read(out / "cells.tsv"), 1):
        fields = line.split("\t")
        if fields[0] == "barrier_flops" and len(fields) == 2:
            barrier = int(fields[1])
        elif fields[0] == "cell" and len(fields) == 5:
            _, instance, ref, count, cell_area = fields
            cells[instance] += int(count)
            area[instance] += int(count) * float(cell_area)
            if re.match(r"^(ASYNC_)?DFF", ref):
                flops[instance] += int(count)
            if ref.startswith("fake"):
                macros[ref] += int(count)
                macro_area[ref] = float(cell_area)
        else:
            fail(f"cells.tsv line {number} not understood: {line}")
    if barrier is None or not cells:
        fail("cells.tsv has no barrier count or no cells")

    paths = parse_paths(read(out / "paths.txt"))
    by_section = defaultdict(list)
    for path in paths:
        by_section[path[0]].append(path)
    instances = sorted(i for i in cells if i != "top")
    for instance in instances:
        if instance not in by_section:
            fail(f"no path section for {instance}")
    if None not in by_section:
        fail("no worst paths of the whole core")

    report = [f"Synthesis of sct_core, {build} build, slow corner, 3.125 ns clock", ""]
    report.append(f"Worst setup slack: {worst:.1f} ps")
    report.append(f"Cells: {sum(cells.values())}, area: {sum(area.values()):.1f} um2, "
                  f"flops: {sum(flops.values())}")
    report.append(f"Convergence barrier mask flops (participation and arrival): {barrier}")
    report.append("")
    report.append("Per unit")
    report.append(f"  {'unit':<14}{'instance':<24}{'cells':>9}{'area um2':>12}{'flops':>9}")
    for instance in instances + ["top"]:
        report.append(f"  {unit_of(instance):<14}{instance:<24}{cells[instance]:>9}"
                      f"{area[instance]:>12.1f}{flops[instance]:>9}")
    report.append("")
    report.append("Macros")
    for ref in sorted(macros):
        report.append(f"  {ref:<20}{macros[ref]:>4} x {macro_area[ref]:.1f} um2")
    if not macros:
        report.append("  none")
    report.append("")
    report.append("Worst paths by unit (slack ps, levels, start, end)")
    for instance in instances:
        report.append(f"  {unit_of(instance)} ({instance})")
        for _, start, end, levels, slack in by_section[instance]:
            report.append(f"    {slack:9.1f} {levels:4d}  {start}  ->  {end}")
    report.append("")
    report.append("Worst paths of the core")
    for _, start, end, levels, slack in by_section[None]:
        report.append(f"    {slack:9.1f} {levels:4d}  {start}  ->  {end}")
    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
