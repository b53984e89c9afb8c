#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run the test that should catch it."""

import argparse
import json
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
BUILD = Path("build/mutants")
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


def make_copy(row):
    """Copy rtl/ into build/mutants/<id>/, link the rest of the tree, and apply the fault."""
    root = BUILD / row["id"]
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    shutil.copytree("rtl", root / "rtl")
    for entry in Path(".").iterdir():
        if entry.name not in ("rtl", "build", ".git"):
            (root / entry.name).symlink_to(os.path.relpath(entry.resolve(), root))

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


def run_mutant(row, timeout):
    if row["test"].count(":") != 1:
        return "no test", "the test column names no bench:testcase"
    bench, testcase = row["test"].split(":")
    bench = Path(bench).name
    root, where = make_copy(row)
    if root is None:
        return "line gone", f"{row['file']} no longer holds the old line"

    command = ["make", "--no-print-directory", "-C", str(root), "bench", f"BENCH_NAME={bench}",
               f"TESTCASE={testcase}", f"BENCH_TIMEOUT={timeout}"]
    with (root / "run.log").open("w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    outcome_file = root / "build/test" / bench / "outcome.json"
    if not outcome_file.exists():
        return "no result", f"the bench did not run, see {root}/run.log"

    # A failed test is a kill; a build error, a crash without results or a time-out is not.
    outcome = json.loads(outcome_file.read_text())
    ending = outcome["runs"].get("results", {"status": None, "results": False})
    if not ending["results"]:
        if ending["status"] is None:
            return "timeout", f"no result within {timeout} s"
        return "no result", f"simulator exit status {ending['status']} without results, see {root}"
    failed = [test for test, (state, _) in outcome["tests"].items() if state == "fail"]
    if failed:
        return "killed", f"{', '.join(failed)} failed ({where})"
    return "survived", f"{testcase} passed ({where})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="units whose rows run; all rows without")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900, help="seconds a mutant may run")
    args = parser.parse_args()

    header, rows = read_table()
    chosen = [row for row in rows if not args.units or row["unit"] in args.units]
    if not chosen:
        sys.exit(f"no mutant rows for {' '.join(args.units) or 'any unit'} in {TABLE}")

    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda row: run_mutant(row, args.timeout), chosen))

    unmet = 0
    for row, (status, detail) in zip(chosen, results):
        waived = row["status"].startswith("waived")
        print(f"{row['id']} {row['unit']} {status}: {detail}" + (f" [{row['status']}]" if waived else ""))
        if not waived:
            row["status"] = status
        unmet += status != "killed" and not waived

    body = ["\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(header + body) + "\n")
    print(f"mutants: {len(chosen) - unmet} of {len(chosen)} killed or waived")
    return 1 if unmet else 0


if __name__ == "__main__":
    sys.exit(main())
