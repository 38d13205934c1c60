#!/usr/bin/env python3
"""Apply each mutant of the table that is in CI to a copy of the tree and run its test.

A mutant is killed when its test fails or hits the cycle watchdog. A build error is not a
kill. A survivor fails the run unless its note waives it, or its note says it is equivalent and
make equiv holds a proof job for it, or the known-issues list names it as a survivor that still
needs a test. Every survivor is counted, whichever of these holds. The proof itself is run by
make equiv, not here.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.dont_write_bytecode = True
sys.path[:0] = [str(ROOT / "dv"), str(ROOT / "dv" / "tests")]
import known_issues  # noqa: E402
import run_top  # noqa: E402

COPY = ["rtl", "dv", "Makefile", "tools"]


def equiv_jobs():
    """Mutant ids that make equiv proves equivalent."""
    for line in (ROOT / "Makefile").read_text().splitlines():
        if line.startswith("EQUIV_JOBS :="):
            return {job.split(":")[0] for job in line.split(":=", 1)[1].split()}
    sys.exit("mutants: EQUIV_JOBS not found in the Makefile")


def run_test(tree, test, jobs, support, seed=None):
    """Exit code of the test on the mutated tree: 0 pass, 1 fail, 3 build error.

    The builds have the options of make test, so that with seed, a (top build folder, unit build
    folder, tree) triple of an unmutated build, only what the mutation changed is compiled.
    """
    kind, _, name = test.partition(":")
    if kind == "unit":
        command = [sys.executable, "dv/run_unit.py", "--unit", name, "--build", "build/unit",
                   "--known", "dv/known_issues.txt", "--jobs", jobs, "--strict", "--coverage"]
        if seed:
            command += ["--seed-build", str(seed[1]), "--seed-root", str(seed[2])]
    elif kind == "top":
        # The support objects come from the unmutated tree, because mutants change rtl/ only.
        command = [sys.executable, "dv/tests/run_top.py", "--build", "build/top", "--known", "/dev/null",
                   "--only", name, "-j", jobs, "--support", str(support), "--stop-early", "--coverage"]
        if seed:
            command += ["--seed", str(seed[0]), "--seed-root", str(seed[2])]
    else:
        raise SystemExit(f"unknown test kind in '{test}'")
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    output = result.stdout + result.stderr
    # A fault of the runner is no kill.
    if (kind == "top" and "harness failed" in output) or "Traceback (most recent call last)" in output:
        return 3, output
    return result.returncode, output


def locate(lines, number, old):
    """Index of the drawn line, or an error text.

    The line at its number is taken when it still holds the text. Otherwise the text must
    occur on exactly one line of the file, because edits above it have moved it.
    """
    if 0 < number <= len(lines) and old in lines[number - 1]:
        return number - 1, None
    found = [i for i, line in enumerate(lines) if old in line]
    if not found:
        return None, "the drawn text is no longer in the file"
    if len(found) > 1:
        places = ", ".join(str(i + 1) for i in found)
        return None, f"the drawn text moved from line {number} and is on lines {places}, so it is ambiguous"
    return found[0], None


def test_run_seed(test_build, tests):
    """(top build, unit build, tree) of make test when it passed every test after the last source
    change, otherwise None."""
    newest = max(path.stat().st_mtime for folder in (ROOT / "rtl", ROOT / "dv") for path in folder.rglob("*")
                 if path.is_file() and "__pycache__" not in path.parts)
    top, unit = test_build / "top", test_build / "unit"
    for test in tests:
        kind, _, name = test.partition(":")
        if kind == "top":
            log, binary = top / "small" / name / "run.log", top / "obj_small" / "Vsct_tb"
        else:
            log, binary = unit / name / "run.log", unit / name / "obj" / "sim"
        if not log.exists() or not binary.exists() or min(log.stat().st_mtime, binary.stat().st_mtime) < newest:
            return None
        text = log.read_text(errors="replace")
        if "TEST PASSED" not in (text if kind == "unit" else text.splitlines()):
            return None
    return top, unit, ROOT


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for item in COPY:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, tree / item)
        else:
            shutil.copy2(source, tree / item)


def run_mutant(row, build, jobs, support, seed):
    """(verdict, message), where verdict is killed, survived or error."""
    tree = build / row["id"]
    copy_tree(tree)
    target = tree / row["file"]
    if not target.exists():
        return "error", f"{row['file']} does not exist"
    lines = target.read_text().splitlines(keepends=True)
    index, problem = locate(lines, int(row["line"]), row["old"])
    if problem:
        return "error", f"{row['file']}:{row['line']}: {problem}"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    suffix = f" (drawn line {row['line']} is now line {index + 1})" if index + 1 != int(row["line"]) else ""

    start = time.monotonic()
    code, output = run_test(tree, row["test"], jobs, support, seed)
    suffix += f" in {time.monotonic() - start:.0f} s"
    # The harness build is large, and only the verdict and the logs are kept.
    for obj in (tree / "build" / "top").glob("obj_*"):
        shutil.rmtree(obj, ignore_errors=True)
    if code == 3:
        return "error", f"build error, which is not a kill{suffix}"
    if code != 0:
        return "killed", f"killed by {row['test']}{suffix}"
    return "survived", f"survived {row['test']}{suffix}\n{output[-2000:]}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", default="2")
    parser.add_argument("--parallel", type=int, default=2)
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--test-build", type=pathlib.Path,
                        help="build folder of make test, whose builds and verdicts are used when they are current")
    args = parser.parse_args()
    listed = known_issues.mutants(args.known)

    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["in_ci"] == "yes"]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]

    build = pathlib.Path(args.build).resolve()
    support = build / "support"
    # Each copy is built in its own folder, so the cache takes paths below the mutant folder as equal.
    for name, value in (("CCACHE_DIR", str(build / "ccache")), ("CCACHE_BASEDIR", str(build)),
                        ("CCACHE_NOHASHDIR", "1"),
                        ("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")):
        os.environ.setdefault(name, value)
    if shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"

    # UNMUTATED BUILD
    # Every test of the table must pass on the unmutated RTL, or its failure on a mutant would
    # prove nothing. When make test has passed these tests on the current sources, its verdicts
    # stand and its builds seed the mutant builds. Otherwise an unmutated copy is built and run.
    tests = sorted({row["test"] for row in rows})
    seed = test_run_seed(args.test_build.resolve(), tests) if args.test_build else None
    if seed:
        support = seed[0] / "support"
        print(f"unmutated: {len(tests)} tests of the table passed in the test run on the current sources",
              flush=True)
    else:
        base = build / "unmutated"
        copy_tree(base)
        top_tests = [test[4:] for test in tests if test.startswith("top:")]
        checks = [test for test in tests if test.startswith("unit:")]
        if top_tests:
            run_top.build_support(str(support), int(args.jobs))
            checks.append("top:" + ",".join(top_tests))
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
            results = list(pool.map(lambda test: run_test(base, test, args.jobs, support), checks))
        for test, (code, output) in zip(checks, results):
            print(f"unmutated {test}: {'PASS' if code == 0 else 'FAIL'}", flush=True)
            if code != 0:
                print(output[-3000:])
        if any(code != 0 for code, _ in results):
            print("mutants: the unmutated tree fails tests of the table, so no mutant is run")
            return 1
        seed = (base / "build" / "top", base / "build" / "unit", base)

    # Top-level mutants rebuild the larger harness, so they start first.
    rows.sort(key=lambda row: not row["test"].startswith("top:"))
    proved = equiv_jobs()
    contradicted = 0
    counts = dict.fromkeys(("killed", "equivalent", "waived", "listed", "survived", "error"), 0)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        results = pool.map(lambda row: run_mutant(row, build, args.jobs, support, seed), rows)
        for row, (verdict, message) in zip(rows, results):
            name, note = row["id"], row["note"]
            claims_equivalence = note.startswith("equivalent:")
            if verdict == "killed" and claims_equivalence:
                message += " (its note says it is equivalent, so the note or its proof is wrong)"
                contradicted += 1
            elif verdict == "survived" and claims_equivalence and name in proved:
                verdict, message = "equivalent", f"survived {row['test']}, {note}"
            elif verdict == "survived" and claims_equivalence:
                message += "\nits note says it is equivalent, but make equiv has no proof job for it"
            elif verdict == "survived" and note.startswith("waived:"):
                verdict, message = "waived", f"survived, {note}"
            elif verdict == "survived" and name in listed:
                verdict, message = "listed", f"survived {row['test']} (known issue: {listed[name]})"
            elif verdict == "killed" and name in listed:
                message += " (listed as a known issue; remove it from the list)"
            tag = {"killed": "KILLED", "equivalent": "PROVED", "waived": "SURVIVED", "listed": "SURVIVED",
                   "survived": "SURVIVED", "error": "ERROR"}[verdict]
            print(f"{tag:<8} {name}: {message}", flush=True)
            counts[verdict] += 1

    survivors = counts["equivalent"] + counts["waived"] + counts["listed"] + counts["survived"]
    print(f"mutants: {len(rows)} run, {counts['killed']} killed, {survivors} survived "
          f"({counts['equivalent']} proved equivalent, {counts['waived']} waived, "
          f"{counts['listed']} listed as known issues, {counts['survived']} neither), "
          f"{counts['error']} could not run")
    if contradicted:
        print(f"mutants: {contradicted} killed although noted as equivalent")
    return 1 if counts["survived"] or counts["error"] or contradicted else 0


if __name__ == "__main__":
    sys.exit(main())
