#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run the test that should catch it."""

import argparse
import json
import os
import shutil
import subprocess
import sys
from collections import Counter
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
KNOWN = Path("dv/known_issues.txt")
BUILD = Path("build/mutants")
TESTED = Path("build/test")
SOURCES = ("Makefile", "rtl", "dv", "include", "tools")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]


def read_table():
    lines = TABLE.read_text().splitlines()
    header = [line for line in lines if line.startswith("#")]
    rows = [line.split("\t") for line in lines if line and not line.startswith("#")]
    if not rows or rows[0] != COLUMNS:
        sys.exit(f"{TABLE}: expected the column row {' '.join(COLUMNS)}")
    for number, row in enumerate(rows[1:], 2):
        if len(row) != len(COLUMNS):
            sys.exit(f"{TABLE}: row {number} has {len(row)} columns")
    return header, [dict(zip(COLUMNS, row)) for row in rows[1:]]


def make_tree(name):
    """Copy rtl/ into build/mutants/<name>/ and link the rest of the tree."""
    root = BUILD / name
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    shutil.copytree("rtl", root / "rtl")
    for entry in Path(".").iterdir():
        if entry.name not in ("rtl", "build", ".git"):
            (root / entry.name).symlink_to(os.path.relpath(entry.resolve(), root))
    return root


def make_copy(row):
    """Copy the tree into build/mutants/<id>/ and apply the fault."""
    root = make_tree(row["id"])
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None, "line gone"
        number = matches[0]
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return root, f"line {number}"


def split_test(test):
    bench, testcase = test.split(":")
    return Path(bench).name, testcase


def run_test(root, bench, testcase, timeout):
    """Run one testcase in a tree; give (status, detail, failed tests)."""
    command = ["make", "--no-print-directory", "-C", str(root), "bench", f"BENCH_NAME={bench}",
               f"TESTCASE={testcase}", f"BENCH_TIMEOUT={timeout}"]
    with (root / "run.log").open("w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    outcome_file = root / "build/test" / bench / "outcome.json"
    if not outcome_file.exists():
        return "no result", f"the bench did not run, see {root}/run.log", []

    # A failed test is a kill; a build error, a crash without results or a time-out is not.
    outcome = json.loads(outcome_file.read_text())
    ending = outcome["runs"].get("results", {"status": None, "results": False})
    if not ending["results"]:
        if ending["status"] is None:
            return "timeout", f"no result within {timeout} s", []
        return "no result", f"simulator exit status {ending['status']} without results, see {root}", []
    failed = [test for test, (state, _) in outcome["tests"].items() if state == "fail"]
    return "ran", "", failed


def newest_source():
    """Time of the newest file that a simulation reads, the mutant table aside."""
    newest = 0.0
    for name in SOURCES:
        top = Path(name)
        for path in [top] if top.is_file() else top.rglob("*"):
            if path.is_file() and "__pycache__" not in path.parts and path.parent != TABLE.parent:
                newest = max(newest, path.stat().st_mtime)
    return newest


def passed_in_make_test(test, newest):
    """Whether make test ran this test after the last source change and it passed there."""
    bench, testcase = split_test(test)
    outcome_file = TESTED / bench / "outcome.json"
    if not outcome_file.exists() or outcome_file.stat().st_mtime <= newest:
        return False
    states = json.loads(outcome_file.read_text())["tests"]
    return states.get(testcase, ["absent"])[0] == "pass"


def run_baseline(test, timeout):
    """Run a test on an unmutated copy, so that a kill is counted only where the test passes."""
    bench, testcase = split_test(test)
    root = make_tree(Path("baseline") / f"{bench}-{testcase}")
    status, detail, failed = run_test(root, bench, testcase, timeout)
    if status != "ran":
        return f"{test} did not run unmutated: {detail}"
    if failed:
        return f"{test} fails without the fault, see {root}"
    return None


def run_mutant(row, timeout):
    if row["test"].count(":") != 1:
        return "no test", "the test column names no bench:testcase"
    bench, testcase = split_test(row["test"])
    root, where = make_copy(row)
    if root is None:
        return "line gone", f"{row['file']} no longer holds the old line"
    if row["status"].startswith("equivalent"):
        return "not run", f"proved equivalent outside CI ({where})"

    status, detail, failed = run_test(root, bench, testcase, timeout)
    if status != "ran":
        return status, detail
    if failed:
        return "killed", f"{', '.join(failed)} failed ({where})"
    return "survived", f"{testcase} passed ({where})"


def known_survivors():
    """Mutant ids listed as known issues, one 'mutants <id> <reason>' line each."""
    ids = set()
    for line in KNOWN.read_text().splitlines():
        fields = line.split(None, 2)
        if len(fields) == 3 and fields[0] == "mutants":
            ids.add(fields[1])
    return ids


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="units or row ids whose rows run; all rows without")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="mutants and baseline runs at once")
    parser.add_argument("--timeout", type=int, default=900, help="seconds a mutant may run")
    args = parser.parse_args()

    header, rows = read_table()
    chosen = [row for row in rows if not args.units or row["unit"] in args.units
              or row["id"] in args.units]
    if not chosen:
        sys.exit(f"no mutant rows for {' '.join(args.units) or 'any unit'} in {TABLE}")

    # A kill counts only where the test passes on the unmutated design. A test that make test
    # passed after the last source change is taken from there, and the others run here.
    # Proved equivalent rows are checked for their line but not run, because they cannot die.
    tests = sorted({row["test"] for row in chosen if row["test"].count(":") == 1
                    and not row["status"].startswith("equivalent")})
    newest = newest_source()
    tested = [test for test in tests if passed_in_make_test(test, newest)]
    tests = [test for test in tests if test not in tested]
    print(f"baseline: {len(tested)} tests passed in make test after the last source change, "
          f"{len(tests)} run here")
    with ThreadPoolExecutor(args.jobs) as pool:
        baseline_runs = [pool.submit(run_baseline, test, args.timeout) for test in tests]
        mutant_runs = [pool.submit(run_mutant, row, args.timeout) for row in chosen]
        baseline = {test: run.result() for test, run in zip(tests, baseline_runs)}
        results = [run.result() for run in mutant_runs]
    for problem in filter(None, baseline.values()):
        print(f"baseline: {problem}")
    results = [("no result", baseline[row["test"]]) if baseline.get(row["test"]) else result
               for row, result in zip(chosen, results)]

    # A survivor on the known-issues list is reported but does not fail the run
    known = known_survivors()
    unmet = 0
    counts = Counter()
    for row, (status, detail) in zip(chosen, results):
        settled = row["status"].startswith(("waived", "equivalent"))
        listed = row["id"] in known
        note = f" [{row['status']}]" if settled else (" [known issue]" if listed else "")
        print(f"{row['id']} {row['unit']} {status}: {detail}{note}")
        if listed and status == "killed":
            print(f"{row['id']}: killed now, so its known-issues line can go")
        if not settled:
            row["status"] = status
        unmet += status != "killed" and not settled and not (listed and status == "survived")
        if status == "killed" or not settled:
            counts[status] += 1
            counts["known"] += listed and status == "survived"
        else:
            counts[row["status"].split(":")[0]] += 1

    body = ["\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(header + body) + "\n")
    print(f"mutants: {summary(counts, len(chosen))}")
    return 1 if unmet else 0


def summary(counts, rows):
    """Count of each way the rows ended, other endings only where they happened."""
    parts = [f"{counts['killed']} killed", f"{counts['equivalent']} proved equivalent",
             f"{counts['waived']} waived"]
    survived = f"{counts['survived']} survived"
    if counts["survived"]:
        survived += f" ({counts['known']} of them known issues)"
    parts.append(survived)
    parts += [f"{count} {status}" for status, count in sorted(counts.items())
              if status not in ("killed", "equivalent", "waived", "survived", "known") and count]
    return f"{', '.join(parts)}, of {rows} mutants"


if __name__ == "__main__":
    sys.exit(main())
