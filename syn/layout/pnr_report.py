#!/usr/bin/env python3
"""One row per unit layout: cells, area, utilization, slack per corner, DRC, unrouted nets, hold buffers, equivalence."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^corner (\S+) setup (-?[\d.]+) hold (-?[\d.]+)$")
UNROUTED_LINE = re.compile(r"^unrouted (\d+)$")
HOLD_LINE = re.compile(r"^hold_buffers (\d+)$")


class Missing(Exception):
    pass


def load_json(path):
    if not path.is_file():
        raise Missing(f"missing {path.name}")
    return json.loads(path.read_text())


def metric(data, key):
    if key not in data:
        raise Missing(f"no {key}")
    return data[key]


def read_run(folder, unit):
    name = f"sct_{unit}"
    logs = folder / "flow" / "logs" / "asap7" / name / "base"
    reports = folder / "flow" / "reports" / "asap7" / name / "base"
    final = load_json(logs / "6_report.json")
    route = load_json(logs / "5_2_route.json")
    row = {
        "cells": metric(final, "finish__design__instance__count__stdcell")
        + metric(final, "finish__design__instance__count__macros"),
        "macros": metric(final, "finish__design__instance__count__macros"),
        "area": metric(final, "finish__design__instance__area"),
        "util": metric(final, "finish__design__instance__utilization"),
        "drc": metric(route, "detailedroute__route__drc_errors"),
    }

    corners_file = reports / "6_corners.rpt"
    if not corners_file.is_file():
        raise Missing("missing 6_corners.rpt")
    for line in corners_file.read_text().splitlines():
        match = CORNER_LINE.match(line)
        if match:
            row[match[1]] = (float(match[2]), float(match[3]))
            continue
        match = UNROUTED_LINE.match(line)
        if match:
            row["unrouted"] = int(match[1])
            continue
        match = HOLD_LINE.match(line)
        if match:
            row["hold"] = int(match[1])
            continue
        raise Missing(f"6_corners.rpt line not understood: {line}")
    for key in CORNERS + ("unrouted", "hold"):
        if key not in row:
            raise Missing(f"6_corners.rpt has no {key}")

    status = folder / "equivalence.rc"
    if not status.is_file():
        raise Missing("no equivalence result")
    code = status.read_text().strip()
    row["equivalence"] = "proved" if code == "0" else f"exit {code}"
    return row


def main():
    top = Path(sys.argv[1])
    failed = False
    print(f"{'unit':<10}{'cells':>8}{'macros':>7}{'area um2':>10}{'util':>6}"
          f"{'WC setup':>10}{'WC hold':>9}{'BC setup':>10}{'BC hold':>9}"
          f"{'DRC':>5}{'unrouted':>9}{'hold':>8}  equivalence  result")
    for unit in sys.argv[2:]:
        try:
            row = read_run(top / unit, unit)
        except (Missing, ValueError) as error:
            print(f"{unit:<10}FAIL: {error}")
            failed = True
            continue
        slacks = [value for corner in CORNERS for value in row[corner]]
        good = (min(slacks) >= 0 and row["drc"] == 0 and row["unrouted"] == 0
                and row["equivalence"] == "proved")
        failed |= not good
        print(f"{unit:<10}{row['cells']:>8}{row['macros']:>7}{row['area']:>10.1f}{row['util']:>6.2f}"
              + "".join(f"{value:>10.1f}{hold:>9.1f}" for value, hold in
                        (row[corner] for corner in CORNERS))
              + f"{row['drc']:>5}{row['unrouted']:>9}{row['hold']:>8}  {row['equivalence']:<11}  "
              + ("pass" if good else "FAIL"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
