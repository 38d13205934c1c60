#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
DV = ROOT / "dv"
TARGET = 90.0
NOT_ON_CORE = ("model:", "spike:", "selftest:")
ARMS = ("if", "else", "elsif", "case")
EXCLUSION = re.compile(r'^(\S+?):(\d+)(?:-(\d+))?\s+(line|branch|all)\s+"([^"]+)"\s+(\S.*)$')
COVER = re.compile(r"\bcover\s+(property|sequence)\b|\bcover\s*\(")
COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)", re.M)

sys.dont_write_bytecode = True
sys.path[:0] = [str(DV), str(DV / "tests")]
import known_issues  # noqa: E402
import run_top  # noqa: E402


def core_tests(list_path, build, only):
    tests = []
    for test in run_top.read_list(list_path):
        tags = [o for o in test["options"] if o.startswith("@")]
        if test["kernel"].startswith(NOT_ON_CORE) or (tags and f"@{build}" not in tags):
            continue
        if only and test["name"] not in only:
            continue
        tests.append(test["name"])
    return tests


def rtl_scope(path):
    """Unit name of an RTL source counted for coverage, or None."""
    try:
        relative = pathlib.Path(path).resolve().relative_to(ROOT)
    except ValueError:
        return None
    parts = relative.parts
    if len(parts) < 3 or parts[0] != "rtl" or parts[1:3] == ("common", "macros"):
        return None
    if relative.name.endswith("_chk.sv"):
        return None
    return parts[1]


def relative(path):
    try:
        return str(pathlib.Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def line_set(text):
    lines = set()
    for item in filter(None, text.split(",")):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# DATABASE
def read_points(dat, errors):
    """Points of the merged database, summed over instances and builds."""
    points = {}
    with open(dat, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", raw)
            if not match:
                errors.append(f"{dat}:{number}: unparsed database line")
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            kind = fields.get("t", "")
            if kind == "covergroup":
                key = (relative(fields.get("f", "")), int(fields.get("l", 0)), 0, kind, fields.get("h", ""))
            else:
                key = (relative(fields.get("f", "")), int(fields.get("l", 0)), int(fields.get("n", 0)), kind,
                       fields.get("o", ""))
            point = points.setdefault(key, {"count": 0, "lines": set(), "name": fields.get("o", "")})
            point["count"] += int(match.group(2))
            point["lines"] |= line_set(fields.get("S", ""))
    return points


# EXCLUSIONS
def read_exclusions(path, errors):
    rules = []
    if not path.exists():
        errors.append(f"{relative(path)} is missing")
        return rules
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{relative(path)}:{number}"
        match = EXCLUSION.match(text)
        if not match or len(match.group(6).split()) < 4:
            errors.append(f'{where}: not \'<file>:<first>[-<last>] line|branch|all "<first line text>" <reason>\'')
            continue
        file, first, last, kind, anchor, reason = match.groups()
        first = int(first)
        last = int(last or first)
        source = ROOT / file
        lines = source.read_text().splitlines() if source.exists() else []
        # Follow the anchor text when edits above have moved the lines.
        found = [i + 1 for i, line in enumerate(lines) if anchor in line]
        if not found:
            errors.append(f"{where}: '{anchor}' is not in {file}")
            continue
        moved = min(found, key=lambda n: abs(n - first))
        rules.append({"file": file, "first": moved, "last": last + moved - first, "kind": kind, "reason": reason,
                      "where": where, "used": 0})
    return rules


def excluded(rules, file, line, kind):
    for rule in rules:
        if rule["file"] == file and rule["first"] <= line <= rule["last"] and rule["kind"] in (kind, "all"):
            rule["used"] += 1
            return rule
    return None


# FIGURES
def structural(points, rules):
    """Per unit: line and branch totals, with the missed items after exclusions."""
    line_hits = collections.defaultdict(int)
    branches = []
    for (file, line, column, kind, name), point in points.items():
        unit = rtl_scope(ROOT / file)
        if unit is None or kind not in ("line", "branch"):
            continue
        for source_line in point["lines"]:
            line_hits[(unit, file, source_line)] += point["count"]
        # Case items and some arms of if chains are filed as line points, though each is a branch.
        if kind == "branch" or name in ARMS:
            branches.append((unit, file, line, column, name, point["count"]))

    units = collections.defaultdict(lambda: {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0,
                                             "excluded": 0, "missed_lines": [], "missed_branches": []})
    for (unit, file, line), count in sorted(line_hits.items()):
        figures = units[unit]
        if count == 0 and excluded(rules, file, line, "line"):
            figures["excluded"] += 1
            continue
        figures["lines"] += 1
        if count:
            figures["lines_hit"] += 1
        else:
            figures["missed_lines"].append((file, line))
    for unit, file, line, column, name, count in sorted(branches):
        figures = units[unit]
        if count == 0 and excluded(rules, file, line, "branch"):
            figures["excluded"] += 1
            continue
        figures["branches"] += 1
        if count:
            figures["branches_hit"] += 1
        else:
            figures["missed_branches"].append((file, line, column, name))
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def unmeasured(points):
    measured = {file for (file, *_rest) in points}
    files = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        if rtl_scope(path) and relative(path) not in measured:
            if re.search(r"\b(function|always\w*)\b", source_text(path)):
                files.append(relative(path))
    return files


# COVER POINTS
def source_text(path):
    """Text with its comments blanked, line numbers kept."""
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group().count("\n"), path.read_text(), flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def declared_cover_points():
    declared = {}
    for path in sorted((ROOT / "rtl").glob("*/sct_*_chk.sv")):
        text = source_text(path)
        for match in COVER.finditer(text):
            line = text.count("\n", 0, match.start()) + 1
            declared[(relative(path), line)] = "cover"
    for folder in (ROOT / "rtl", DV / "tb"):
        for path in sorted(folder.rglob("*.sv")):
            text = source_text(path)
            for match in COVERGROUP.finditer(text):
                declared[(relative(path), text.count("\n", 0, match.start()) + 1)] = f"covergroup {match.group(1)}"
    return declared


def cover_points(points, declared, errors):
    measured = {}
    for (file, line, column, kind, name), point in points.items():
        if kind == "user" and (rtl_scope(ROOT / file) is not None or file.endswith("_chk.sv")):
            label = f"{file}:{line} {name}"
        elif kind == "covergroup":
            label = f"{file}:{line} {name}"
        else:
            continue
        measured[label] = measured.get(label, 0) + point["count"]
    seen = {(file, line) for (file, line, _, kind, _) in points if kind in ("user", "covergroup")}
    for (file, line), what in declared.items():
        if what == "cover" and (file, line) not in seen:
            errors.append(f"{file}:{line}: cover statement is not in the coverage database")
    groups = {file for (file, _, _, kind, _) in points if kind == "covergroup"}
    for (file, line), what in declared.items():
        if what.startswith("covergroup") and file not in groups:
            errors.append(f"{file}:{line}: {what} has no bins in the coverage database")
    return measured


# RUNS
def newest_source():
    return max(path.stat().st_mtime for folder in (ROOT / "rtl", DV) for path in folder.rglob("*")
               if path.is_file() and "__pycache__" not in path.parts)


def reusable(folders, known, newest):
    """The coverage data of an earlier run, when every run in folders passed or is a known issue
    and wrote its data after the last source change; otherwise None."""
    dats = []
    for folder, name in folders:
        dat, log = folder / "coverage.dat", folder / "run.log"
        if name in known and not dat.exists() and log.exists() and log.stat().st_mtime > newest:
            print(f"NOTE  {name} is a known issue and stopped before writing coverage data, so it is not counted")
            continue
        if not dat.exists() or dat.stat().st_mtime < newest or not log.exists():
            return None
        lines = log.read_text(errors="replace").splitlines()
        if not any(line.startswith("TEST PASSED") for line in lines) and name not in known:
            return None
        dats.append(dat)
    return dats


def run_tests(args, out, build, newest, errors):
    tests = core_tests(args.list, build, set(filter(None, args.only.split(","))))
    if args.test_build:
        folders = [(args.test_build / "top" / build / name, name) for name in tests]
        dats = reusable(folders, known_issues.tests(args.known), newest)
        if dats is not None:
            print(f"using the coverage data of {len(tests)} top-level tests on the {build} build from the test run")
            return dats
    folder = out / "top" / build
    for name in tests:
        (folder / name / "coverage.dat").unlink(missing_ok=True)
    command = [sys.executable, str(DV / "tests" / "run_top.py"), "--coverage", "--build", str(out / "top"),
               "--builds", build, "--list", str(args.list), "--known", str(args.known), "--only",
               ",".join(tests), "-j", str(args.jobs), *(["--reuse"] if args.reuse else [])]
    print(f"running {len(tests)} top-level tests on the {build} build with coverage", flush=True)
    if subprocess.run(command, cwd=ROOT).returncode != 0:
        errors.append(f"top-level tests on the {build} build failed")
    dats = []
    known = known_issues.tests(args.known)
    for name in tests:
        dat = folder / name / "coverage.dat"
        if dat.exists():
            dats.append(dat)
        elif name in known:
            print(f"NOTE  {build}/{name} is a known issue and stopped before writing coverage data, so it is not counted")
        else:
            errors.append(f"{build}/{name} wrote no coverage data (crash or time-out)")
    return dats


def run_units(args, out, newest, errors):
    units = sorted(path.name for path in (DV / "unit").iterdir() if (path / "tb.f").exists())
    if args.test_build:
        folders = [(args.test_build / "unit" / unit, f"unit-{unit}") for unit in units]
        dats = reusable(folders, known_issues.tests(args.known), newest)
        if dats is not None:
            print(f"using the coverage data of {len(units)} unit testbenches from the test run")
            return dats
    print(f"running {len(units)} unit testbenches with coverage", flush=True)

    def one(unit):
        command = [sys.executable, str(DV / "run_unit.py"), "--unit", unit, "--build", str(out / "unit"),
                   "--known", str(args.known), "--jobs", "1", "--coverage"]
        return subprocess.run(command, cwd=ROOT, capture_output=True, text=True)

    dats = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for unit, result in zip(units, pool.map(one, units)):
            print(result.stdout.strip(), flush=True)
            dat = out / "unit" / unit / "coverage.dat"
            if result.returncode != 0:
                errors.append(f"unit-{unit} failed")
            elif not dat.exists():
                errors.append(f"unit-{unit} wrote no coverage data")
            else:
                dats.append(dat)
    return dats


def merge(dats, out, name, errors):
    merged = out / f"{name}.dat"
    merged.unlink(missing_ok=True)
    if not dats:
        errors.append("no coverage data to merge")
        return None
    log = out / "merge.log"
    with open(log, "w") as handle:
        code = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, dats)],
                              stdout=handle, stderr=subprocess.STDOUT).returncode
    if code != 0 or not merged.exists():
        errors.append(f"verilator_coverage could not merge the data, see {log}")
        return None
    if name != "merged":
        return merged
    annotated = out / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    with open(log, "a") as handle:
        subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
                       stdout=handle, stderr=subprocess.STDOUT)
    return merged


# REPORT
def report(units, measured, rules, out):
    lines = []
    lines.append(f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    total = collections.Counter()
    for unit in sorted(units):
        f = units[unit]
        for key in ("lines", "lines_hit", "branches", "branches_hit", "excluded"):
            total[key] += f[key]
        lines.append(f"{unit:<10} {f['lines_hit']:>7}/{f['lines']:<7} {percent(f['lines_hit'], f['lines']):>6.1f} "
                     f"{f['branches_hit']:>7}/{f['branches']:<7} {percent(f['branches_hit'], f['branches']):>6.1f} "
                     f"{f['excluded']:>9}")
    line_figure = percent(total["lines_hit"], total["lines"])
    branch_figure = percent(total["branches_hit"], total["branches"])
    lines.append(f"{'total':<10} {total['lines_hit']:>7}/{total['lines']:<7} {line_figure:>6.1f} "
                 f"{total['branches_hit']:>7}/{total['branches']:<7} {branch_figure:>6.1f} {total['excluded']:>9}")

    # Largest uncovered areas
    missed = collections.Counter()
    for f in units.values():
        for file, _ in f["missed_lines"]:
            missed[file] += 1
        for file, *_ in f["missed_branches"]:
            missed[file] += 1
    lines.append("")
    lines.append("largest uncovered areas (missed lines + branches per file):")
    for file, count in missed.most_common(12):
        lines.append(f"  {count:>5}  {file}")

    hit = sorted(label for label, count in measured.items() if count)
    never = sorted(label for label, count in measured.items() if not count)
    lines.append("")
    lines.append(f"cover points: {len(hit)} hit, {len(never)} never hit")
    lines.extend(f"  hit    {label}" for label in hit)
    lines.extend(f"  missed {label}" for label in never)

    details = []
    for unit in sorted(units):
        by_file = collections.defaultdict(list)
        for file, line in units[unit]["missed_lines"]:
            by_file[file].append(line)
        for file in sorted(by_file):
            spans = ", ".join(f"{a}-{b}" if a != b else f"{a}" for a, b in ranges(by_file[file]))
            details.append(f"missed lines {file}: {spans}")
        for file, line, column, name in units[unit]["missed_branches"]:
            details.append(f"missed branch {file}:{line}.{column} {name}")
    for rule in rules:
        details.append(f"exclusion {rule['where']} removed {rule['used']} points: {rule['reason']}")
    (out / "missed.txt").write_text("\n".join(details) + "\n")
    return lines, line_figure, branch_figure, len(never)


def totals(units):
    hit = sum(f["lines_hit"] for f in units.values()), sum(f["branches_hit"] for f in units.values())
    total = sum(f["lines"] for f in units.values()), sum(f["branches"] for f in units.values())
    return percent(hit[0], total[0]), percent(hit[1], total[1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="build folder, outside the repository")
    parser.add_argument("--builds", default="small,large")
    parser.add_argument("--list", type=pathlib.Path, default=DV / "tests" / "top.list")
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--known", type=pathlib.Path, default=DV / "known_issues.txt")
    parser.add_argument("--exclusions", type=pathlib.Path, default=DV / "coverage" / "exclusions")
    parser.add_argument("--test-build", type=pathlib.Path,
                        help="build folder of make test, whose coverage data is used when it is current")
    parser.add_argument("--no-units", action="store_true", help="leave out the unit testbenches")
    parser.add_argument("--reuse", action="store_true", help="reuse the harness of the last run")
    parser.add_argument("-j", "--jobs", type=int, default=8)
    args = parser.parse_args()

    start = time.monotonic()
    out = pathlib.Path(args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    errors = []

    # RUN AND MERGE
    newest = newest_source()
    builds = args.builds.split(",")
    unit_dats = [] if args.no_units else run_units(args, out, newest, errors)
    build_dats = {build: run_tests(args, out, build, newest, errors) for build in builds}
    merged = merge(unit_dats + [dat for dats in build_dats.values() for dat in dats], out, "merged", errors)

    # MEASURE
    # Each build is measured against the RTL it elaborates, then the union of both is judged.
    rules = read_exclusions(args.exclusions, errors)
    per_build = {}
    for build in builds if len(builds) > 1 else []:
        own = merge(unit_dats + build_dats[build], out, build, errors)
        if own:
            per_build[build] = totals(structural(read_points(own, errors), rules))
    for rule in rules:
        rule["used"] = 0
    points = read_points(merged, errors) if merged else {}
    units = structural(points, rules)
    declared = declared_cover_points()
    measured = cover_points(points, declared, errors)
    lines, line_figure, branch_figure, never = report(units, measured, rules, out)
    for build, (line_part, branch_part) in per_build.items():
        lines.append(f"{build} build with the unit testbenches: lines {line_part:.1f}%, branches {branch_part:.1f}%")
    for rule in rules:
        if rule["used"] == 0:
            print(f"WARNING {rule['where']}: exclusion matches no missed line or branch, remove it")
    if not units:
        errors.append("the database holds no line or branch point of rtl/")
    for file in unmeasured(points):
        print(f"NOTE  {file} has procedural code but no coverage points (package functions are not instrumented)")

    print("\n".join(lines))
    (out / "coverage.txt").write_text("\n".join(lines) + "\n")
    print(f"details in {out / 'missed.txt'}, annotated sources in {out / 'annotated'}")
    print(f"coverage run took {time.monotonic() - start:.0f} s")

    # VERDICT
    # A missed figure or cover point fails unless the known-issues list names it as a missed target.
    misses = []
    if line_figure < TARGET:
        misses.append(("coverage", f"line coverage {line_figure:.1f}% is below {TARGET:.0f}%"))
    if branch_figure < TARGET:
        misses.append(("coverage", f"branch coverage {branch_figure:.1f}% is below {TARGET:.0f}%"))
    if not measured:
        errors.append("the checkers declare no cover statement and no covergroup")
    if never:
        misses.append(("cover-points", f"{never} cover points are never hit (listed above as missed)"))
    for error in errors:
        print(f"ERROR {error}")
    unwaived = 0
    for name, miss in misses:
        waiver = known_issues.target(args.known, name)
        print(f"MISS  {miss}" + (f" (known issue, target {name}: {waiver})" if waiver else ""))
        unwaived += waiver is None
    print("COVERAGE FAILED" if errors or unwaived else "COVERAGE PASSED")
    return 1 if errors or unwaived else 0


if __name__ == "__main__":
    sys.exit(main())
