#!/usr/bin/env python3
"""Layout results of each unit from its sign-off figures, DRC reports and status files."""

import argparse
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
PER_CORNER = ("setup_slack", "hold_slack", "setup_tns", "hold_tns")
COUNTS = ("cells", "macros", "signal_nets", "unrouted_nets", "open_wiring", "drc_violations")
AREAS = ("cell_area", "die_area")
TIME_OUT = 124


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {}
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        try:
            if words == ["end"]:
                ended = True
            elif len(words) == 3 and words[0] in PER_CORNER and words[1] in CORNERS:
                figures[(words[0], words[1])] = float(words[2])
            elif len(words) == 2 and words[0] in COUNTS:
                figures[words[0]] = int(words[1])
            elif len(words) == 2 and words[0] in AREAS:
                figures[words[0]] = float(words[1])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: line not understood: {line!r}") from None
    wanted = [(name, corner) for name in PER_CORNER for corner in CORNERS]
    wanted += list(COUNTS) + list(AREAS)
    missing = [str(key) for key in wanted if key not in figures]
    if missing or not ended:
        raise ReportError(f"{path}: incomplete, missing {', '.join(missing) or 'the end line'}")
    return figures


# The router's DRC reports hold one block per violation, each opened by its type.
def count_violations(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    count = sum(1 for line in text.splitlines() if line.startswith("violation type"))
    if text.strip() and count == 0:
        raise ReportError(f"{path}: no violation type found in a report that is not empty")
    return count


def read_status(path, what):
    if not path.is_file():
        raise ReportError(f"{path} is missing, so the {what} did not run")
    return path.read_text().strip()


def unit_row(unit_dir, unit):
    layout_status = read_status(unit_dir / "layout.status", "layout")
    if layout_status == str(TIME_OUT):
        raise ReportError(f"{unit}: the layout timed out")
    if layout_status != "0":
        raise ReportError(f"{unit}: the layout failed with exit status {layout_status}")
    reports = unit_dir / "flow" / "reports" / "ihp-sg13g2" / unit / "base"
    figures = read_signoff(reports / "signoff.txt")
    figures["route_drc"] = count_violations(reports / "5_route_drc.rpt")
    figures["final_drc"] = count_violations(reports / "signoff_drc.rpt")
    figures["equivalence"] = read_status(unit_dir / "equivalence.status", "equivalence check")
    return figures


def failures(unit, figures):
    found = []
    for name in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            if figures[(name, corner)] < 0:
                found.append(f"{unit}: negative {name.replace('_', ' ')} at the {corner} corner")
    for name in ("unrouted_nets", "open_wiring", "drc_violations", "route_drc", "final_drc"):
        if figures[name] != 0:
            found.append(f"{unit}: {figures[name]} {name.replace('_', ' ')}")
    if figures["equivalence"] != "equivalent":
        found.append(f"{unit}: routed netlist not proved equal to the RTL ({figures['equivalence']})")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="layout folder with one folder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "setup slow", "hold slow", "setup fast", "hold fast", "cells", "macros",
              "area um2", "DRC", "unrouted", "equivalence")
    print("  ".join(f"{title:>11}" for title in header))
    problems = []
    for unit in args.units:
        try:
            figures = unit_row(args.dir / unit, unit)
        except ReportError as error:
            problems.append(str(error))
            print(f"{unit:>11}  no result")
            continue
        row = [unit]
        for corner in CORNERS:
            row += [f"{figures[('setup_slack', corner)]:.3f}", f"{figures[('hold_slack', corner)]:.3f}"]
        row += [figures["cells"], figures["macros"], f"{figures['cell_area']:.0f}",
                figures["route_drc"] + figures["final_drc"], figures["unrouted_nets"], figures["equivalence"]]
        print("  ".join(f"{str(value):>11}" for value in row))
        problems += failures(unit, figures)

    for problem in problems:
        print(f"pnr: {problem}")
    if problems:
        print(f"pnr: {len(problems)} problems in {len(args.units)} units")
        return 1
    print(f"pnr: {len(args.units)} units routed, timed and proved equal to their RTL")
    return 0


if __name__ == "__main__":
    sys.exit(main())
