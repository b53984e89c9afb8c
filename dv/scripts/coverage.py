#!/usr/bin/env python3
"""Run the benches built for coverage, merge their coverage and hold it against the target."""

import argparse
import hashlib
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

import regress

KINDS = ("line", "branch")


def read_bench(path):
    settings = regress.read_settings(path)
    if "filelist" not in settings:
        sys.exit(f"coverage: {path} lacks filelist")
    return settings


def read_filelist(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += read_filelist(line[3:].strip())
        elif not line.startswith(("+", "-")):
            files.append(line)
    return files


def read_points(path):
    """Map each coverage point, taken over all instances, to its count."""
    points = defaultdict(int)
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"coverage: {path}:{number}: cannot read '{line[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        # A covergroup bin is named by h, other points only placed by it in one instance.
        if fields.get("t") != "covergroup":
            fields.pop("h", None)
        points[tuple(sorted(fields.items()))] += int(match.group(2))
    return {key: count for key, count in points.items()}


def read_exclusions(path, design):
    """Each line is 'file first[-last] reason' or 'bin name reason'; a line without a reason is an error."""
    exclusions = []
    bins = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"bin\s+(\S+)\s+(\S.*)", line)
        if match:
            bins[match.group(1)] = {"where": f"{path}:{number}", "reason": match.group(2), "seen": False}
            continue
        match = re.fullmatch(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)", line)
        if not match:
            sys.exit(f"coverage: {path}:{number}: expected 'file first[-last] reason', got '{line}'")
        file, first, last, reason = match.groups()
        if file not in design:
            sys.exit(f"coverage: {path}:{number}: {file} is not a design file")
        exclusions.append({"where": f"{path}:{number}", "file": file, "first": int(first),
                           "last": int(last or first), "reason": reason, "points": 0})
    return exclusions, bins


def excluded(exclusions, fields):
    line = int(fields["l"])
    for exclusion in exclusions:
        if exclusion["file"] == fields["f"] and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["points"] += 1
            return True
    return False


def tool(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: '{' '.join(command)}' failed with exit status {result.returncode}\n"
                 f"{result.stdout}{result.stderr}")
    return result.stdout


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def covergroup_bins(groups, exclusions):
    """Print the covergroup bins; an empty bin fails unless excluded, and so does a hit illegal bin."""
    failed = False
    needed = {name: count for name, (kind, count) in groups.items() if kind not in ("ignore", "illegal")}
    hit = sum(1 for name, count in needed.items() if count and name not in exclusions)
    counted = sum(1 for name in needed if name not in exclusions)
    print(f"\ncovergroup bins hit: {hit} of {counted}, {len(needed) - counted} excluded")
    for name, count in sorted(needed.items()):
        if name in exclusions:
            exclusions[name]["seen"] = True
            state = "excl"
        else:
            state = "hit " if count else "MISS"
        print(f"  {state} {count:>8}  {name}")
    for name, (kind, count) in sorted(groups.items()):
        if kind == "illegal" and count:
            print(f"coverage: illegal bin {name} was hit {count} times")
            failed = True
    if not groups:
        print("coverage: no covergroup bin in the data")
        failed = True
    elif hit < counted:
        print(f"coverage: {counted - hit} covergroup bins are empty and not excluded")
        failed = True
    for name, exclusion in sorted(exclusions.items()):
        if not exclusion["seen"]:
            print(f"coverage: {exclusion['where']}: the exclusion names no covergroup bin ({name})")
            failed = True
        elif needed.get(name):
            print(f"coverage: {exclusion['where']}: the excluded bin {name} was hit {needed[name]} times")
            failed = True
    return failed


def build_key(filelist, options):
    """Digest of a build: its options and every line of its file lists, nested ones included."""
    lines = []

    def walk(path):
        for line in Path(path).read_text().splitlines():
            line = line.split("//")[0].strip()
            if line.startswith("-f "):
                walk(line[3:].strip())
            elif line:
                lines.append(line)

    walk(filelist)
    text = "\n".join(options + ["--"] + lines)
    return hashlib.sha1(text.encode()).hexdigest()[:12]


def point_name(fields, design, covers, exclusions, bin_exclusions):
    """Kind and name of a point that the targets count, or None."""
    if fields.get("t") == "covergroup":
        name = fields.get("h", "")
        if fields.get("bin_type", "") in ("ignore", "illegal") or name in bin_exclusions:
            return None
        return "bin", name
    if fields["f"] == covers and fields.get("page", "").startswith("v_user"):
        return "cover", fields.get("o", "")
    if fields["f"] in design and fields.get("t") in KINDS and not excluded(exclusions, fields):
        return fields["t"], tuple(sorted(fields.items()))
    return None


def test_seconds(results):
    """Wall time of the tests in a results file, and a second for the start."""
    try:
        cases = ElementTree.parse(results).getroot().iter("testcase")
        return 1.0 + sum(float(case.get("time") or 0) for case in cases)
    except (OSError, ElementTree.ParseError):
        return 1.0


def choose(argv):
    """Pick tests from a coverage run of whole benches that hold the targets, shortest first.

    Every cover point and covergroup bin that the whole run hits is taken first, then tests are
    added by new line and branch points a second until both reach the target.
    """
    parser = argparse.ArgumentParser(description=choose.__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("benches", nargs="+")
    args = parser.parse_args(argv)
    build = Path(args.build)
    design = set(read_filelist(args.design))
    exclusions, bin_exclusions = read_exclusions(args.exclusions, design)

    hits = {}
    seconds = {}
    points = defaultdict(set)
    for bench in args.benches:
        for data in sorted((build / bench / "tests").glob("*/*.dat")):
            test = f"{bench}:{data.parent.name}"
            hits[test] = set()
            seconds[test] = test_seconds(data.with_suffix(".xml"))
            for key, count in read_points(data).items():
                name = point_name(dict(key), design, args.covers, exclusions, bin_exclusions)
                if name is None:
                    continue
                points[name[0]].add(name)
                if count:
                    hits[test].add(name)
    if not hits:
        print(f"coverage: no test data under {build}")
        return 1
    reached = set().union(*hits.values())

    def wanted(covered):
        kinds = {name[0] for name in reached - covered if name[0] in ("cover", "bin")}
        for kind in KINDS:
            if 100.0 * sum(1 for name in covered if name[0] == kind) < args.target * len(points[kind]):
                kinds.add(kind)
        return kinds

    # A cover point or bin weighs as much as a hundred lines, because each one is required.
    def worth(test, covered, kinds):
        new = [name for name in hits[test] - covered if name[0] in kinds]
        return sum(100 if name[0] in ("cover", "bin") else 1 for name in new) / seconds[test]

    chosen = []
    covered = set()
    while kinds := wanted(covered):
        scores = {test: worth(test, covered, kinds) for test in hits if test not in chosen}
        best = max(scores, key=scores.get, default=None)
        if best is None or scores[best] == 0:
            print(f"coverage: the run does not reach the target in {', '.join(sorted(kinds))}")
            return 1
        chosen.append(best)
        covered |= hits[best]

    # Tests that the later ones made redundant are dropped, the longest first.
    for test in sorted(chosen, key=seconds.get, reverse=True):
        rest = set().union(*(hits[other] for other in chosen if other != test))
        if not wanted(rest):
            chosen.remove(test)
            covered = rest

    for kind in KINDS + ("cover", "bin"):
        hit = sum(1 for name in covered if name[0] == kind)
        print(f"{kind}: {hit} of {len(points[kind])} ({percent(hit, len(points[kind])).strip()}), "
              f"whole run {sum(1 for name in reached if name[0] == kind)}")
    print(f"{len(chosen)} of {len(hits)} tests, {sum(seconds[test] for test in chosen):.0f} of "
          f"{sum(seconds.values()):.0f} s")
    for test in sorted(chosen):
        print(f"  {test:<60} {seconds[test]:6.0f} s")
    return 0


def main():
    if sys.argv[1:2] == ["choose"]:
        return choose(sys.argv[2:])
    if sys.argv[1:2] == ["key"]:
        keys = argparse.ArgumentParser(description="print the digest of a coverage build")
        keys.add_argument("--filelist", required=True)
        keys.add_argument("options", nargs="*")
        args = keys.parse_args(sys.argv[2:])
        print(build_key(args.filelist, args.options))
        return 0
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, required=True)
    parser.add_argument("--make", default="make", help="make command that builds a bench")
    parser.add_argument("--known", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("tests", nargs="+", help="bench:test, or a bench for all its tests")
    args = parser.parse_args()
    build = Path(args.build)
    status = 0

    only = defaultdict(list)
    for name in args.tests:
        bench, _, test = name.partition(":")
        only[bench] += [test] if test else []
    args.benches = list(only)

    # Builds run one at a time with every core and below the tests' priority, so that the
    # tests of the first bench built, the longest one among them, start early.
    def setup(bench):
        started = time.monotonic()
        status = subprocess.run(["nice", "-n", "10", args.make, "--no-print-directory", f"-j{args.jobs}",
                                 f"coverage-build-{bench}"], stdin=subprocess.DEVNULL).returncode
        print(f"coverage: {bench} set up in {time.monotonic() - started:.0f} s (exit status {status})",
              flush=True)

    regress.run_benches(build, args.benches, args.jobs, args.known, setup=setup, only=only)

    # Test outcome, read as make test reads it
    regress.BUILD_HOLDER[0] = build
    if regress.report(argparse.Namespace(known=args.known, benches=args.benches)):
        print("coverage: a bench did not build or run, or a test failed")
        status = 1

    # Merge and annotate
    data = {bench: sorted((build / bench / "tests").glob("*/*.dat")) for bench in args.benches}
    for bench, files in data.items():
        if not files:
            print(f"coverage: {bench} wrote no coverage data")
            status = 1
    inputs = [str(path) for files in data.values() for path in files]
    if not inputs:
        print("coverage: no coverage data at all")
        return 1
    merged = build / "merged.dat"
    tool(["verilator_coverage", "--write", str(merged)] + inputs)
    tool(["verilator_coverage", "--annotate", str(build / "annotated"), "--annotate-min", "1", str(merged)])
    points = read_points(merged)

    # Design points by file, less the exclusions
    design = read_filelist(args.design)
    exclusions, bin_exclusions = read_exclusions(args.exclusions, set(design))
    totals = defaultdict(lambda: [0, 0])
    covers = {}
    groups = {}
    missed = []
    for key, count in points.items():
        fields = dict(key)
        if fields.get("t") == "covergroup":
            name = fields.get("h", "")
            kind = fields.get("bin_type", "")
            groups.setdefault(name, [kind, 0])[1] += count
            continue
        if fields["f"] == args.covers and fields.get("page", "").startswith("v_user"):
            name = fields.get("o", "")
            covers[name] = covers.get(name, 0) + count
            continue
        if fields["f"] not in design or fields.get("t") not in KINDS:
            continue
        if excluded(exclusions, fields):
            continue
        tally = totals[(fields["f"], fields["t"])]
        tally[1] += 1
        if count > 0:
            tally[0] += 1
        else:
            missed.append(f"{fields['f']}:{fields['l']} {fields['t']} {fields.get('o', '')}")

    unused = [exclusion for exclusion in exclusions if exclusion["points"] == 0]
    for exclusion in unused:
        print(f"coverage: {exclusion['where']}: the exclusion removes no coverage point")
        status = 1

    # Per-unit table
    print(f"\n{'unit':<28}{'lines':>18}{'branches':>18}")
    grand = {kind: [0, 0] for kind in KINDS}
    absent = []
    built = set()
    for bench in args.benches:
        settings_file = build / bench / "bench.txt"
        if settings_file.exists() and data.get(bench):
            built.update(read_filelist(read_bench(settings_file)["filelist"]))
    for file in design:
        cells = []
        for kind in KINDS:
            hit, total = totals.get((file, kind), (0, 0))
            grand[kind][0] += hit
            grand[kind][1] += total
            cells.append(f"{percent(hit, total)} {hit:>4}/{total:<4}")
        print(f"{Path(file).stem:<28}{cells[0]:>18}{cells[1]:>18}")
        if file not in built:
            absent.append(file)
    hit = sum(grand[kind][0] for kind in KINDS)
    total = sum(grand[kind][1] for kind in KINDS)
    cells = [f"{percent(*grand[kind])} {grand[kind][0]:>4}/{grand[kind][1]:<4}" for kind in KINDS]
    print(f"{'total':<28}{cells[0]:>18}{cells[1]:>18}")
    print(f"{'lines and branches':<28}{percent(hit, total) + f' {hit:>4}/{total:<4}':>18}"
          f"   target {args.target:g}%, {sum(e['points'] for e in exclusions)} points excluded")
    (build / "missed.txt").write_text("".join(line + "\n" for line in sorted(missed)))
    print(f"uncovered points: {build / 'missed.txt'}, annotated sources: {build / 'annotated'}")

    for file in absent:
        print(f"coverage: {file} is in no bench that ran")
        status = 1

    # Cover points of the bound cover module
    hit_covers = sum(1 for count in covers.values() if count)
    print(f"\ncover points hit: {hit_covers} of {len(covers)}")
    for name, count in sorted(covers.items()):
        print(f"  {'hit ' if count else 'MISS'} {count:>8}  {name}")
    if not covers:
        print(f"coverage: no cover point of {args.covers} in the data")
        status = 1
    elif hit_covers < len(covers):
        print(f"coverage: {len(covers) - hit_covers} cover points of the test plan were not hit")
        status = 1

    if covergroup_bins(groups, bin_exclusions):
        status = 1

    # Lines and branches are each held against the target.
    for kind in KINDS:
        kind_hit, kind_total = grand[kind]
        if kind_total == 0:
            print(f"coverage: no design {kind} point in the data")
            status = 1
        elif 100.0 * kind_hit < args.target * kind_total:
            print(f"coverage: {kind} coverage {percent(kind_hit, kind_total).strip()} is below the target of {args.target:g}%")
            status = 1
    print("coverage: " + ("passed" if status == 0 else "failed"))
    return status


if __name__ == "__main__":
    sys.exit(main())
