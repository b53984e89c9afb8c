#!/usr/bin/env python3
"""Layout results of each unit from its sign-off figures, DRC reports and status files."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
PER_CORNER = ("setup_slack", "hold_slack", "setup_tns", "hold_tns")
LIMITS = ("max_slew_violations", "max_capacitance_violations", "max_fanout_violations")
COUNTS = ("cells", "macros", "signal_nets", "unrouted_nets", "open_wiring", "drc_violations", "registers")
AREAS = ("cell_area", "die_area")
TIME_OUT = 124

# Budgets are written with four decimals, so sums agree to within this.
TOLERANCE = 0.0005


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
            elif len(words) == 3 and words[0] in LIMITS and words[1] in CORNERS:
                figures[(words[0], words[1])] = int(words[2])
            elif len(words) == 4 and words[0] == "clock_latency" and words[1] in CORNERS:
                figures[("clock_latency", words[1])] = (float(words[2]), float(words[3]))
            elif len(words) == 6 and words[0] == "reference_offset" and words[2] in CORNERS \
                    and words[3] in ("max", "min"):
                figures.setdefault("reference_offsets", {})[(words[1], words[2], words[3])] = float(words[4])
            elif len(words) == 2 and words[0] in COUNTS:
                figures[words[0]] = int(words[1])
            elif len(words) == 2 and words[0] in AREAS:
                figures[words[0]] = float(words[1])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: line not understood: {line!r}") from None
    wanted = [(name, corner) for name in PER_CORNER + LIMITS for corner in CORNERS]
    wanted += list(COUNTS) + list(AREAS)
    if figures.get("registers", 0) > 0:
        wanted += [("clock_latency", corner) for corner in CORNERS]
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


# Port delays as the timer held them at sign-off, one port a line
DELAY_LINE = re.compile(
    r"^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{(\S+)\}\]( -rise| -fall)? -(min|max)"
    r" -add_delay(?: -reference_pin \[get_pins \{([^}]+)\}\])? \[get_ports \{([^}]+)\}\]$")
PERIOD_LINE = re.compile(r"^create_clock -name (\S+) -period ([0-9.]+) \[get_ports \{([^}]+)\}\]")
UNCERTAINTY_LINE = re.compile(r"^set_clock_uncertainty -(setup|hold) ([0-9.]+) (?:\[get_clocks \{)?([^ }\]]+)")


def read_applied_constraints(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text().replace("\\\n", " ")
    applied = {"delays": {}, "period": None, "setup": None, "hold": None, "clock_port": None}
    for number, line in enumerate(text.splitlines(), 1):
        line = " ".join(line.split())
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = DELAY_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: delay not understood: {line!r}")
            direction, value, _, _, min_max, reference, ports = match.groups()
            for port in ports.split():
                entry = applied["delays"].setdefault(port, {"direction": direction})
                if entry["direction"] != direction:
                    raise ReportError(f"{path}:{number}: {port} has both input and output delays")
                seen = entry.get(min_max)
                if seen is not None and seen != (float(value), reference):
                    raise ReportError(f"{path}:{number}: {port} has two {min_max} delays")
                entry[min_max] = (float(value), reference)
        elif line.startswith("create_clock"):
            match = PERIOD_LINE.match(line)
            if not match or applied["period"] is not None:
                raise ReportError(f"{path}:{number}: clock not understood: {line!r}")
            applied["period"] = float(match.group(2))
            applied["clock_port"] = match.group(3)
        elif line.startswith("set_clock_uncertainty"):
            match = UNCERTAINTY_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: uncertainty not understood: {line!r}")
            applied[match.group(1)] = float(match.group(2))
    for name in ("period", "setup", "hold"):
        if applied[name] is None:
            raise ReportError(f"{path}: no clock {name}")
    return applied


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
    figures["applied"] = read_applied_constraints(reports / "signoff.sdc")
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
    for name in LIMITS:
        for corner in CORNERS:
            if figures[(name, corner)] != 0:
                found.append(f"{unit}: {figures[(name, corner)]} {name.replace('_', ' ')} at the {corner} corner")
    if figures["equivalence"] != "equivalent":
        found.append(f"{unit}: routed netlist not proved equal to the RTL ({figures['equivalence']})")
    return found


def stated_figure(sdc, name):
    match = re.search(rf"^set {name} (-?[0-9.]+)\s*$", sdc.read_text(), re.M)
    if not match:
        raise ReportError(f"{sdc}: no value of {name}")
    return float(match.group(1))


def port_bits(delays, pin, width):
    if width == 1 and pin in delays:
        return [pin]
    return [f"{pin}[{bit}]" for bit in range(width - 1, -1, -1)]


def cut_pairs(rest, rows, carve, problems):
    """Driving and receiving port of every net that crosses between two pieces of a unit laid out in parts."""
    nets = {}
    for instance in carve["instances"]:
        part = instance["cell"]
        if part not in rows:
            raise ReportError(f"{rest}: part {part} has no layout result")
        delays = rows[part]["applied"]["delays"]
        for pin, wires in instance["pins"].items():
            for port, wire in zip(port_bits(delays, pin, len(wires)), wires):
                if port not in delays:
                    if pin != rows[part]["applied"]["clock_port"]:
                        problems.append(f"{rest}: {part} {port} has no delay in its layout's constraints")
                    continue
                sides = nets.setdefault(wire, {"drivers": [], "receivers": []})
                role = "drivers" if delays[port]["direction"] == "output" else "receivers"
                sides[role].append((part, port))
    pairs = []
    for wire, sides in sorted(nets.items()):
        if wire.startswith("to_"):
            sides["drivers"].append((rest, wire))
        elif wire.startswith("from_"):
            sides["receivers"].append((rest, wire))
        for driver in sides["drivers"]:
            for receiver in sides["receivers"]:
                pairs.append((driver, receiver, wire.startswith(("to_", "from_"))))
    return pairs


def bus(port):
    return port.split("[")[0]


def check_cuts(rest, rows, carve, margin, skew_bound, listing):
    """Each cut's two shares against one period less its uncertainty, and each side on its own clock."""
    problems = []
    groups = {}
    extra = margin + skew_bound
    for (driver_unit, driver), (receiver_unit, receiver), through_rest in cut_pairs(rest, rows, carve, problems):
        driving = rows[driver_unit]["applied"]
        receiving = rows[receiver_unit]["applied"]
        out_delays = driving["delays"][driver]
        in_delays = receiving["delays"][receiver]
        key = (driver_unit, bus(driver), receiver_unit, bus(receiver))
        group = groups.setdefault(key, {"bits": 0, "sums": [], "one_sided": 0, "faults": set()})
        group["bits"] += 1
        if "max" not in out_delays or "max" not in in_delays:
            group["one_sided"] += 1
            listing.append(f"{driver_unit} {driver} -> {receiver_unit} {receiver}: no budget on "
                           f"{'the driving' if 'max' not in out_delays else 'the receiving'} side")
            continue
        out_max, out_reference = out_delays["max"]
        in_max, in_reference = in_delays["max"]
        # A piece with registers times its cut ports against its own clock,
        # and both pieces of a cut that skips the rest do so alike.
        for unit, port, reference in ((driver_unit, driver, out_reference), (receiver_unit, receiver, in_reference)):
            if through_rest and unit != rest and rows[unit]["registers"] > 0 and reference is None:
                group["faults"].add(f"{unit} {bus(port)} on the ideal clock")
            if unit == rest and reference is not None:
                group["faults"].add(f"{unit} {bus(port)} against a reference pin of a piece without registers")
        if not through_rest and (out_reference is None) != (in_reference is None):
            group["faults"].add("one side against its own clock and the other on the ideal clock")
        if driving["period"] != receiving["period"]:
            group["faults"].add("the two sides have different periods")
        uncertainty = receiving["setup"] + (extra if in_reference is not None else 0.0)
        driving_share = driving["period"] - driving["setup"] - out_max
        receiving_share = receiving["period"] - receiving["setup"] - in_max
        wanted = receiving["period"] - uncertainty
        total = driving_share + receiving_share
        group["sums"].append((driving_share, receiving_share, total, wanted))
        status = "ok"
        if abs(total - wanted) > TOLERANCE:
            status = "FAIL"
            group["faults"].add(f"shares add up to {total:.3f} ns, not {wanted:.3f} ns")
        # Hold: the earliest change that the driving side keeps, less the
        # receiving side's part of the skew, is the arrival it assumes.
        if "min" in out_delays and "min" in in_delays:
            earliest = driving["hold"] - out_delays["min"][0]
            assumed = earliest - (extra if in_delays["min"][1] is not None else 0.0)
            if abs(in_delays["min"][0] - assumed) > TOLERANCE:
                status = "FAIL"
                group["faults"].add(f"earliest arrival {in_delays['min'][0]:.3f} ns where the driving side "
                                    f"keeps {earliest:.3f} ns")
        else:
            status = "FAIL"
            group["faults"].add("no hold budget on both sides")
        listing.append(f"{driver_unit} {driver} -> {receiver_unit} {receiver}: {driving_share:.4f} + "
                       f"{receiving_share:.4f} = {total:.4f}, want {wanted:.4f} {status}")

    print(f"cuts of {rest}: driving share + receiving share = one period less the cut's uncertainty")
    for (driver_unit, driver_bus, receiver_unit, receiver_bus), group in sorted(groups.items()):
        line = f"  {driver_unit} {driver_bus} -> {receiver_unit} {receiver_bus}, {group['bits']} bits"
        if group["sums"]:
            driving = sorted({f"{share:.3f}" for share, _, _, _ in group["sums"]})
            receiving = sorted({f"{share:.3f}" for _, share, _, _ in group["sums"]})
            wanted = sorted({f"{want:.3f}" for _, _, _, want in group["sums"]})
            line += f": {'/'.join(driving)} + {'/'.join(receiving)} ns, want {'/'.join(wanted)} ns"
        if group["one_sided"]:
            line += f", {group['one_sided']} bits with a budget on one side only"
        print(line + (" FAIL" if group["faults"] else ""))
        for fault in sorted(group["faults"]):
            problems.append(f"{rest}: cut {driver_unit} {driver_bus} -> {receiver_unit} {receiver_bus}: {fault}")
    return problems


def check_insertion(unit, figures, margin):
    """The clock offset taken at the cut ports against the range of the piece's own tree."""
    problems = []
    references = {reference for entry in figures["applied"]["delays"].values()
                  for min_max in ("max", "min") if min_max in entry for reference in [entry[min_max][1]]
                  if reference is not None}
    if not references:
        return problems, None
    if figures["registers"] == 0:
        return [f"{unit}: cut ports timed against a reference pin in a piece without registers"], None
    if len(references) > 1:
        problems.append(f"{unit}: cut ports timed against {len(references)} reference pins")
    offsets = figures.get("reference_offsets", {})
    taken = {}
    for reference in sorted(references):
        for corner in CORNERS:
            early, late = figures[("clock_latency", corner)]
            line = f"  {unit} {corner}: insertion delay {early:.3f} to {late:.3f} ns"
            for min_max in ("max", "min"):
                offset = offsets.get((reference, corner, min_max))
                if offset is None:
                    problems.append(f"{unit}: no clock offset for {min_max} delays at the {corner} corner")
                    continue
                taken[(corner, min_max)] = offset
                line += f", {'setup' if min_max == 'max' else 'hold'} offset {offset:.3f} ns"
                if offset < early - margin - TOLERANCE or offset > late + margin + TOLERANCE:
                    problems.append(f"{unit}: {min_max} delays at the {corner} corner taken {offset:.3f} ns after "
                                    f"the clock, outside the tree's {early:.3f} to {late:.3f} ns by more than "
                                    f"the margin ({margin:.3f} ns)")
            print(line + f" (reference {reference})")
    return problems, taken


def check_skew(rest, parts, taken, skew_bound):
    """Skew left between the parts' trees when the L2's tree balances them at the slow corner."""
    timed = {part: taken[part] for part in parts if taken.get(part)}
    if not timed or any(("slow", "max") not in offsets or ("fast", "max") not in offsets
                        for offsets in timed.values()):
        return [f"{rest}: the parts' clock offsets are not all known, so their skew is not checked"]
    latest = max(timed, key=lambda part: timed[part][("slow", "max")])
    scale = timed[latest][("fast", "max")] / timed[latest][("slow", "max")]
    residuals = {part: offsets[("fast", "max")] - scale * offsets[("slow", "max")]
                 for part, offsets in timed.items()}
    skew = max(residuals.values()) - min(residuals.values())
    print(f"  skew between the parts' trees at the fast corner, balanced at the slow one: {skew:.3f} ns "
          f"(bound {skew_bound:.3f} ns; " +
          ", ".join(f"{part} {value:+.3f}" for part, value in sorted(residuals.items())) + ")")
    if skew > skew_bound + TOLERANCE:
        return [f"{rest}: skew between the parts' trees {skew:.3f} ns, over the bound of {skew_bound:.3f} ns"]
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="layout folder with one folder per unit")
    parser.add_argument("--sdc", type=Path, help="constraints that state the cut margin and skew bound")
    parser.add_argument("--cut-rest", action="append", default=[],
                        help="rest of a unit laid out in parts, whose cuts are checked")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "setup slow", "hold slow", "setup fast", "hold fast", "cells", "macros",
              "area um2", "DRC", "unrouted", "slew/cap/fo", "equivalence")
    print("  ".join(f"{title:>11}" for title in header))
    problems = []
    rows = {}
    for unit in args.units:
        try:
            figures = unit_row(args.dir / unit, unit)
        except ReportError as error:
            problems.append(str(error))
            print(f"{unit:>11}  no result")
            continue
        rows[unit] = figures
        row = [unit]
        for corner in CORNERS:
            row += [f"{figures[('setup_slack', corner)]:.3f}", f"{figures[('hold_slack', corner)]:.3f}"]
        row += [figures["cells"], figures["macros"], f"{figures['cell_area']:.0f}",
                figures["route_drc"] + figures["final_drc"], figures["unrouted_nets"],
                "/".join(str(max(figures[(name, corner)] for corner in CORNERS)) for name in LIMITS),
                figures["equivalence"]]
        print("  ".join(f"{str(value):>11}" for value in row))
        problems += failures(unit, figures)

    # Cuts inside units laid out in parts
    if args.cut_rest:
        listing = []
        try:
            if args.sdc is None:
                raise ReportError("the cuts need --sdc for the stated margin and skew bound")
            margin = stated_figure(args.sdc, "cut_margin")
            skew_bound = stated_figure(args.sdc, "cut_skew_bound")
        except ReportError as error:
            problems.append(str(error))
            args.cut_rest = []
        for rest in args.cut_rest:
            carve_path = args.dir / rest / "synth" / "carve.json"
            if rest not in rows or not carve_path.is_file():
                problems.append(f"{rest}: no layout result or no map of its cut ports, so its cuts are not checked")
                continue
            carve = json.loads(carve_path.read_text())
            parts = sorted({instance["cell"] for instance in carve["instances"]})
            if any(part not in rows for part in parts):
                problems.append(f"{rest}: not every part has a layout result, so its cuts are not checked")
                continue
            problems += check_cuts(rest, rows, carve, margin, skew_bound, listing)
            print(f"clock insertion delay of the parts of {rest}, over the clock pins of their registers and macros, "
                  f"beside the offset taken at their cut ports (margin {margin:.3f} ns)")
            taken = {}
            for part in parts:
                found, taken[part] = check_insertion(part, rows[part], margin)
                problems += found
            problems += check_skew(rest, parts, taken, skew_bound)
        (args.dir / "cuts.txt").write_text("\n".join(listing) + "\n")
        print(f"every cut port's shares are listed in {args.dir / 'cuts.txt'}")

    for problem in problems:
        print(f"pnr: {problem}")
    if problems:
        print(f"pnr: {len(problems)} problems in {len(args.units)} units")
        return 1
    print(f"pnr: {len(args.units)} units routed, timed and proved equal to their RTL")
    return 0


if __name__ == "__main__":
    sys.exit(main())
