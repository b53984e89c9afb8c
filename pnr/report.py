#!/usr/bin/env python3
"""Layout results of each unit from its sign-off figures, DRC reports and status files."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
PER_CORNER = ("setup_slack", "hold_slack", "setup_tns", "hold_tns")
LIMITS = ("max_slew_violations", "max_capacitance_violations", "max_fanout_violations")
COUNTS = ("cells", "macros", "signal_nets", "unrouted_nets", "open_wiring", "drc_violations", "registers")
AREAS = ("cell_area", "die_area")
TIME_OUT = 124

# Stages of a unit, each stamped with the token of the pass it ran in
STAGES = ("synth", "layout", "equiv")

# A slack this large means that no path was timed.
UNTIMED_SLACK = 1e6

# Clock and reset pins, which are no cut
KEPT_CLOCKS = ("clk_i", "rst_ni")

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
            key = tuple(words[:2]) if len(words) > 2 and words[1] in CORNERS else (words[0] if words else None)
            if key in figures or (key == "end" and ended):
                raise ReportError(f"{path}:{number}: {' '.join(words[:2])} given twice")
            if words == ["end"]:
                ended = True
            elif words == ["open_wiring", "unchecked"]:
                figures["open_wiring"] = None
            elif len(words) == 4 and words[0] == "limit_violations":
                figures["limit_violations"] = tuple(int(word) for word in words[1:])
            elif len(words) == 3 and words[0] in PER_CORNER and words[1] in CORNERS:
                figures[(words[0], words[1])] = float(words[2])
            elif len(words) == 3 and words[0] in LIMITS and words[1] in CORNERS:
                figures[(words[0], words[1])] = int(words[2])
            elif len(words) == 4 and words[0] == "clock_latency" and words[1] in CORNERS:
                figures[("clock_latency", words[1])] = (float(words[2]), float(words[3]))
            elif len(words) == 3 and words[0] == "clock_latency" and words[1] in CORNERS and words[2] == "missing":
                pass
            elif len(words) == 2 and words[0] == "reference":
                figures["reference"] = None if words[1] == "none" else words[1]
            elif words[:1] == ["reference_arrival"] and len(words) in (3, 4) and words[1] in CORNERS \
                    and (len(words) == 4 or words[2] == "missing"):
                figures[("reference_arrival", words[1])] = \
                    None if words[2:] == ["missing"] else (float(words[2]), float(words[3]))
            elif words[:1] == ["port_flops"] and len(words) in (3, 8) and words[1] in CORNERS \
                    and (len(words) == 8 or words[2] == "missing"):
                figures[("port_flops", words[1])] = \
                    None if words[2:] == ["missing"] else (int(words[2]), *map(float, words[3:]))
            elif len(words) == 2 and words[0] in COUNTS:
                figures[words[0]] = int(words[1])
            elif len(words) == 2 and words[0] in AREAS:
                figures[words[0]] = float(words[1])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: line not understood: {line!r}") from None
    wanted = [(name, corner) for name in PER_CORNER + LIMITS for corner in CORNERS]
    wanted += list(COUNTS) + list(AREAS) + ["reference", "limit_violations"]
    if figures.get("registers", 0) > 0:
        wanted += [("clock_latency", corner) for corner in CORNERS]
    if figures.get("reference"):
        wanted += [(name, corner) for name in ("reference_arrival", "port_flops") for corner in CORNERS]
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
PERIOD_LINE = re.compile(r"^create_clock -name (\S+) -period ([0-9.]+) \[get_ports \{([^}]+)\}\]$")
UNCERTAINTY_LINE = re.compile(r"^set_clock_uncertainty -(setup|hold) ([0-9.]+) (?:\[get_clocks \{(\S+)\}\]|(\w+))$")
TRANSITION_LINE = re.compile(r"^set_clock_transition ([0-9.]+) \[get_clocks \{(\S+)\}\]$")
PROPAGATED_LINE = re.compile(r"^set_propagated_clock (?:\[get_clocks \{(\S+)\}\]|\[all_clocks\])$")
LOAD_LINE = re.compile(r"^set_load -pin_load ([0-9.]+) \[get_ports \{([^}]+)\}\]$")
DRIVER_LINE = re.compile(
    r"^set_driving_cell -library \S+ -lib_cell (\S+) -pin \{(\S+)\} -input_transition_rise [0-9.]+"
    r" -input_transition_fall [0-9.]+ \[get_ports \{([^}]+)\}\]$")

# The requirements' one core clock, 80 MHz
REQUIRED_PERIOD = 12.5


def sdc_statements(text):
    """Each command of an SDC with its first line number, continuations joined and spaces collapsed."""
    statement, first = [], None
    for number, line in enumerate(text.splitlines(), 1):
        if not statement and (not line.strip() or line.lstrip().startswith("#")):
            continue
        first = first or number
        statement.append(line[:-1] if line.endswith("\\") else line)
        if not line.endswith("\\"):
            yield first, " ".join(" ".join(statement).split())
            statement, first = [], None
    if statement:
        yield first, " ".join(" ".join(statement).split())


def read_applied_constraints(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    applied = {"delays": {}, "period": None, "setup": None, "hold": None, "transition": None, "clock_port": None,
               "propagated": False, "loads": {}, "drivers": {}, "exceptions": [], "unstated": [], "one_edge": []}
    delay_clocks = set()
    clock_name = None
    for number, line in sdc_statements(path.read_text()):
        command = line.split()[0]
        if command in ("set_input_delay", "set_output_delay"):
            match = DELAY_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: delay not understood: {line!r}")
            direction, value, clock, edge, min_max, reference, ports = match.groups()
            delay_clocks.add(clock)
            for port in ports.split():
                if edge:
                    applied["one_edge"].append(f"{port} ({min_max}{edge})")
                entry = applied["delays"].setdefault(port, {"direction": direction})
                if entry["direction"] != direction:
                    raise ReportError(f"{path}:{number}: {port} has both input and output delays")
                seen = entry.get(min_max)
                if seen is not None and seen != (float(value), reference):
                    raise ReportError(f"{path}:{number}: {port} has two {min_max} delays")
                entry[min_max] = (float(value), reference)
        elif command == "create_clock":
            match = PERIOD_LINE.match(line)
            if not match or applied["period"] is not None:
                raise ReportError(f"{path}:{number}: clock not understood: {line!r}")
            clock_name = applied["clock"] = match.group(1)
            applied["period"] = float(match.group(2))
            applied["clock_port"] = match.group(3)
        elif command == "set_clock_uncertainty":
            match = UNCERTAINTY_LINE.match(line)
            if not match or applied[match.group(1)] is not None or (match.group(3) or match.group(4)) != clock_name:
                raise ReportError(f"{path}:{number}: uncertainty not understood: {line!r}")
            applied[match.group(1)] = float(match.group(2))
        elif command == "set_clock_transition":
            match = TRANSITION_LINE.match(line)
            if not match or applied["transition"] is not None or match.group(2) != clock_name:
                raise ReportError(f"{path}:{number}: clock transition not understood: {line!r}")
            applied["transition"] = float(match.group(1))
        elif command == "set_propagated_clock":
            match = PROPAGATED_LINE.match(line)
            if not match or match.group(1) not in (None, clock_name):
                raise ReportError(f"{path}:{number}: propagated clock not understood: {line!r}")
            applied["propagated"] = True
        elif command == "set_load":
            match = LOAD_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: load not understood: {line!r}")
            for port in match.group(2).split():
                applied["loads"][port] = float(match.group(1))
        elif command == "set_driving_cell":
            match = DRIVER_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: driving cell not understood: {line!r}")
            for port in match.group(3).split():
                applied["drivers"][port] = (match.group(1), match.group(2))
        elif command == "set_false_path":
            applied["exceptions"].append((number, line))
        elif command != "current_design":
            applied["unstated"].append((number, command))
    for name in ("period", "setup", "hold", "transition"):
        if applied[name] is None:
            raise ReportError(f"{path}: no clock {name}")
    if delay_clocks - {clock_name}:
        raise ReportError(f"{path}: port delays on {', '.join(sorted(delay_clocks - {clock_name}))}, "
                          f"not on the clock {clock_name}")
    return applied


def stated_constraints(sdc):
    """Clock, port environment and exceptions that the constraints state for every layout."""
    text = sdc.read_text()
    stated = {"period": stated_figure(sdc, "clock_period"), "setup": stated_figure(sdc, "setup_uncertainty")}
    for name, pattern in (("hold", r"^set_clock_uncertainty -hold ([0-9.]+) "),
                          ("transition", r"^set_clock_transition ([0-9.]+) "),
                          ("load", r"^set_load ([0-9.]+) \[all_outputs\]\s*$")):
        match = re.search(pattern, text, re.M)
        if not match:
            raise ReportError(f"{sdc}: no {name} that the report reads")
        stated[name] = float(match.group(1))
    match = re.search(r"^set_driving_cell -lib_cell (\S+) -pin (\S+) \$data_inputs\s*$", text, re.M)
    if not match:
        raise ReportError(f"{sdc}: no driving cell that the report reads")
    stated["driver"] = match.groups()
    stated["exceptions"] = stated_exceptions(sdc, text)
    return stated


# Commands that cut, stretch or bound a path, or set a design rule
EXCEPTION_COMMANDS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
                      "set_disable_timing", "set_case_analysis", "set_max_transition", "set_max_capacitance",
                      "set_max_fanout", "set_clock_groups", "set_clock_latency", "set_timing_derate")


def stated_exceptions(sdc, text):
    """False paths of the constraints as the sign-off constraints write them, with their two ports.

    We read only the form that the constraints use, a path between two ports
    that are each held in a variable, and fail on any other exception."""
    ports = dict(re.findall(r"^\s*set (\w+) \[get_ports -quiet (\w+)\]\s*$", text, re.M))
    exceptions = []
    for line in text.splitlines():
        words = line.split()
        if not words or words[0] not in EXCEPTION_COMMANDS:
            continue
        if words[0] != "set_false_path" or len(words) != 5 or words[1::2] != ["-from", "-to"] \
                or any(word[1:] not in ports for word in words[2::2]):
            raise ReportError(f"{sdc}: exception not read by the report: {line.strip()!r}")
        start, end = ports[words[2][1:]], ports[words[4][1:]]
        exceptions.append((f"set_false_path -from [get_ports {{{start}}}] -to [get_ports {{{end}}}]", start, end))
    return exceptions


def read_status(path, what):
    if not path.is_file():
        raise ReportError(f"{path} is missing, so the {what} did not run")
    return path.read_text().strip()


# Port declarations at the head of a routed netlist
PORT_LINE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][A-Za-z0-9_$]*)\s*;")


def read_ports(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    ports = {}
    with path.open() as netlist:
        for line in netlist:
            match = PORT_LINE.match(line)
            if match:
                direction, high, low, name = match.groups()
                if high is None:
                    ports[name] = direction
                else:
                    for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                        ports[f"{name}[{bit}]"] = direction
            elif re.match(r"^\s*(input|output|inout)\b", line):
                raise ReportError(f"{path}: port declaration not understood: {line.strip()!r}")
            elif ports and re.match(r"^\s*(wire|sg13g2_|RM_IHPSG13|assign)", line):
                break
    if not ports:
        raise ReportError(f"{path}: no port declarations found")
    return ports


# Flops, latches and SRAM macros, each with a clock pin or two
SEQUENTIAL_CELL = re.compile(r"^\s*(?:sg13g2_s?df|sg13g2_dl[hl]|RM_IHPSG13)\w*\s")


def count_sequential(path):
    with path.open() as netlist:
        return sum(1 for line in netlist if SEQUENTIAL_CELL.match(line))


# Each limit check lists the pins that break it, one a line.
def count_violators(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    count = sum(1 for line in text.splitlines() if line.strip().endswith("(VIOLATED)"))
    if text.strip() and count == 0:
        raise ReportError(f"{path}: no violating pin found in a list that is not empty")
    return count


def check_pass(unit_dir, unit, token):
    """Every stage of the unit ran in the latest pass, so no figure is left from an earlier one."""
    for stage in STAGES:
        stamp = unit_dir / f"{stage}.pass"
        if not stamp.is_file():
            raise ReportError(f"{unit}: the {stage} stage did not run in the latest pass")
        if stamp.read_text().strip() != token:
            raise ReportError(f"{unit}: the {stage} stage ran in an earlier pass, not the latest one")


def unit_row(unit_dir, unit, token):
    check_pass(unit_dir, unit, token)
    layout_status = read_status(unit_dir / "layout.status", "layout")
    if layout_status == str(TIME_OUT):
        raise ReportError(f"{unit}: the layout timed out")
    if layout_status != "0":
        raise ReportError(f"{unit}: the layout failed with exit status {layout_status}")
    reports = unit_dir / "flow" / "reports" / "ihp-sg13g2" / unit / "base"
    results = unit_dir / "flow" / "results" / "ihp-sg13g2" / unit / "base"
    figures = read_signoff(reports / "signoff.txt")
    figures["route_drc"] = count_violations(reports / "5_route_drc.rpt")
    figures["final_drc"] = count_violations(reports / "signoff_drc.rpt")
    figures["equivalence"] = read_status(unit_dir / "equivalence.status", "equivalence check")
    figures["applied"] = read_applied_constraints(reports / "signoff.sdc")
    figures["ports"] = read_ports(results / "6_final.v")
    figures["sequential"] = count_sequential(results / "6_final.v")
    for name in LIMITS:
        for corner in CORNERS:
            check = name.removesuffix("_violations")
            figures[("violators", name, corner)] = count_violators(reports / f"signoff_{check}_{corner}.rpt")
    return figures


def failures(unit, figures, stated):
    found = []
    for name in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            slack = figures[(name, corner)]
            # We go by the sign, because a slack printed as -0.000 is negative but rounded.
            if not math.isfinite(slack) or abs(slack) >= UNTIMED_SLACK:
                found.append(f"{unit}: no path timed for {name.replace('_', ' ')} at the {corner} corner")
            elif math.copysign(1.0, slack) < 0:
                found.append(f"{unit}: negative {name.replace('_', ' ')} at the {corner} corner ({slack:.3f} ns)")
    for name in ("setup_tns", "hold_tns"):
        for corner in CORNERS:
            tns = figures[(name, corner)]
            if tns != 0 or math.copysign(1.0, tns) < 0:
                found.append(f"{unit}: {name.split('_')[0]} TNS {tns:.3f} ns at the {corner} corner, not zero")
    if figures["open_wiring"] is None:
        found.append(f"{unit}: the routed wiring was not checked for opens")
    for name in ("unrouted_nets", "open_wiring", "drc_violations", "route_drc", "final_drc"):
        if figures[name]:
            found.append(f"{unit}: {figures[name]} {name.replace('_', ' ')}")
    for name in LIMITS:
        for corner in CORNERS:
            counted = figures[(name, corner)]
            listed = figures[("violators", name, corner)]
            if counted != 0:
                found.append(f"{unit}: {counted} {name.replace('_', ' ')} at the {corner} corner")
            if listed != counted:
                found.append(f"{unit}: {listed} pins in the list of {name.replace('_', ' ')} at the {corner} "
                             f"corner, where the sign-off figures count {counted}")
    for name, count in zip(("slew", "capacitance", "fanout"), figures["limit_violations"]):
        if count != 0:
            found.append(f"{unit}: {count} maximum {name} violations over all corners, as the timer counts them")
    if figures["registers"] < figures["sequential"]:
        found.append(f"{unit}: {figures['sequential']} flops, latches and macros in its routed netlist, but "
                     + ("no register at sign-off, so the unit was timed on the ideal clock" if not figures["registers"]
                        else f"only {figures['registers']} register clock pins at sign-off"))
    found += clock_failures(unit, figures["applied"], stated)
    found += environment_failures(unit, figures, stated)
    if figures["equivalence"] != "equivalent":
        found.append(f"{unit}: routed netlist not proved equal to the RTL ({figures['equivalence']})")
    return found


def period_fault(period):
    return f"clock period {period:.3f} ns, not the required {REQUIRED_PERIOD:.3f} ns ({1000 / REQUIRED_PERIOD:.0f} MHz)"


def clock_failures(unit, applied, stated):
    found = []
    if abs(applied["period"] - REQUIRED_PERIOD) > TOLERANCE:
        found.append(f"{unit}: {period_fault(applied['period'])} at sign-off")
    if not applied["propagated"]:
        found.append(f"{unit}: sign-off on the ideal clock, as its constraints do not propagate {applied['clock']}")
    if stated is None:
        return found
    for name, label in (("setup", "setup uncertainty"), ("hold", "hold uncertainty"),
                        ("transition", "clock transition")):
        if abs(applied[name] - stated[name]) > TOLERANCE:
            found.append(f"{unit}: {label} {applied[name]:.3f} ns at sign-off, where the constraints state "
                         f"{stated[name]:.3f} ns")
    return found


def environment_failures(unit, figures, stated):
    """Port loads and drivers as the constraints state them, and no exception or limit of the layout's own."""
    found = []
    applied = figures["applied"]
    if applied["one_edge"]:
        found.append(f"{unit}: {len(applied['one_edge'])} port delays on one edge only, which leaves the other "
                     f"unconstrained, such as {', '.join(applied['one_edge'][:4])}")
    if stated is None:
        return found
    unstated = list(applied["unstated"])
    # A stated false path holds only in a unit that has both its ports.
    ports = figures["ports"]
    allowed = [line for line, start, end in stated["exceptions"] if start in ports and end in ports]
    unstated += [(number, "set_false_path") for number, line in applied["exceptions"] if line not in allowed]
    if unstated:
        found.append(f"{unit}: {len(unstated)} commands at sign-off that the constraints do not state, such as "
                     + ", ".join(f"{command} (line {number})" for number, command in sorted(unstated)[:4]))
    outputs = [port for port, direction in sorted(ports.items()) if direction == "output"]
    inputs = [port for port, direction in sorted(ports.items())
              if direction == "input" and port != applied["clock_port"]]
    loads = [port for port in outputs if abs(applied["loads"].get(port, -1.0) - stated["load"]) > TOLERANCE]
    if loads:
        found.append(f"{unit}: {len(loads)} outputs without the stated load of {stated['load']:.3f} pF, such as "
                     + ", ".join(f"{port} ({applied['loads'].get(port, 'none')})" for port in loads[:4]))
    drivers = [port for port in inputs if applied["drivers"].get(port) != stated["driver"]]
    if drivers:
        found.append(f"{unit}: {len(drivers)} inputs not driven by the stated {'/'.join(stated['driver'])}, such as "
                     + ", ".join(f"{port} ({'/'.join(applied['drivers'].get(port, ('none',)))})"
                                 for port in drivers[:4]))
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
        if wire.startswith(("to_", "from_")) and wire not in rows[rest]["applied"]["delays"]:
            problems.append(f"{rest}: {wire} has no delay in its layout's constraints")
            continue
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


def check_cuts(rest, rows, carve, skew_bound, listing):
    """Each cut's two shares against one period less its uncertainty, and each side on its own clock."""
    problems = []
    groups = {}
    extra = skew_bound
    for (driver_unit, driver), (receiver_unit, receiver), _ in cut_pairs(rest, rows, carve, problems):
        driving = rows[driver_unit]["applied"]
        receiving = rows[receiver_unit]["applied"]
        out_delays = driving["delays"][driver]
        in_delays = receiving["delays"][receiver]
        key = (driver_unit, bus(driver), receiver_unit, bus(receiver))
        group = groups.setdefault(key, {"bits": 0, "sums": [], "one_sided": 0, "faults": set()})
        group["bits"] += 1
        if "max" not in out_delays or "max" not in in_delays:
            group["one_sided"] += 1
            group["faults"].add("a budget on one side only")
            listing.append(f"{driver_unit} {driver} -> {receiver_unit} {receiver}: no budget on "
                           f"{'the driving' if 'max' not in out_delays else 'the receiving'} side")
            continue
        out_max, out_reference = out_delays["max"]
        in_max, in_reference = in_delays["max"]
        # A piece with registers times its cut ports against its own
        # reference, and a piece without them on the ideal clock.
        for unit, port, reference in ((driver_unit, driver, out_reference), (receiver_unit, receiver, in_reference)):
            if rows[unit]["registers"] > 0 and reference is None:
                group["faults"].add(f"{unit} {bus(port)} on the ideal clock")
            if rows[unit]["registers"] == 0 and reference is not None:
                group["faults"].add(f"{unit} {bus(port)} against a reference pin of a piece without registers")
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


def unit_side(rows, unit, pin, width, index):
    """Name of one bit of a pin as the unit's own layout has it, or None."""
    delays = rows[unit]["applied"]["delays"]
    if width == 1 and pin in delays:
        return pin
    name = f"{pin}[{width - 1 - index}]"
    return name if name in delays else None


def split_map(rows, rest, carve):
    """Every bit of the whole unit's ports, as the parts and the rest laid out alone name it."""
    sides = {}
    for instance in carve["instances"]:
        part = instance["cell"]
        if part not in rows:
            continue
        for pin, texts in instance["pins"].items():
            for index, text in enumerate(texts):
                if re.match(r"^(from_|to_|\d+'b)", text) or pin in KEPT_CLOCKS:
                    continue
                name = unit_side(rows, part, pin, len(texts), index)
                if name is not None:
                    sides.setdefault(text, []).append((part, name))
    if rest in rows:
        for port in rows[rest]["applied"]["delays"]:
            sides.setdefault(port, []).append((rest, port))
    return sides


def bit_indices(names):
    """Bit numbers of each port, with None for a port without a range."""
    indices = {}
    for name in names:
        match = re.fullmatch(r"(.+)\[(\d+)\]", name)
        if match:
            indices.setdefault(match.group(1), set()).add(int(match.group(2)))
        else:
            indices.setdefault(name, set()).add(None)
    return indices


def split_ports(rows, rest, carve):
    """Bit numbers of the whole unit's ports: those that the rest keeps, and the outputs that only parts drive."""
    if rest not in rows:
        return None
    cut_ports = {port["name"] for port in carve["ports"]}
    names = [port for port in rows[rest]["ports"] if bus(port) not in cut_ports]
    for name, bounds in carve["dropped_outputs"].items():
        if bounds is None:
            names.append(name)
        else:
            names += [f"{name}[{bit}]" for bit in range(min(bounds), max(bounds) + 1)]
    return bit_indices(names)


def width_fault(ports, pin, width):
    """Why a pin of the top's wiring and the unit's own port cannot be paired bit by bit, or None."""
    bits = ports.get(pin)
    if bits is None:
        return f"no port {pin} in its layout"
    if bits == {None}:
        return None if width == 1 else f"{width} bits in the top's wiring, one in its layout"
    if bits != set(range(width)):
        return f"{width} bits in the top's wiring, {len(bits)} numbered {min(bits)} to {max(bits)} in its layout"
    return None


def cut_bit(driving, receiving, out_delays, in_delays, skew_bound):
    """Shares of one bit of a cut between units, and its faults."""
    faults = []
    if any(min_max not in entry for entry in (out_delays, in_delays) for min_max in ("max", "min")):
        return None, ["without both delays on both sides"]
    extra = skew_bound if in_delays["max"][1] is not None else 0.0
    wanted = receiving["period"] - receiving["setup"] - extra
    driving_share = driving["period"] - driving["setup"] - out_delays["max"][0]
    receiving_share = receiving["period"] - receiving["setup"] - in_delays["max"][0]
    if abs(driving_share + receiving_share - wanted) > TOLERANCE:
        faults.append(f"{driving_share:.3f} + {receiving_share:.3f} ns, not {wanted:.3f} ns")
    # Hold: the earliest change that the driving side keeps, less the
    # receiving side's part of the skew, is the arrival it assumes.
    earliest = driving["hold"] - out_delays["min"][0]
    assumed = earliest - (skew_bound if in_delays["min"][1] is not None else 0.0)
    if abs(in_delays["min"][0] - assumed) > TOLERANCE:
        faults.append(f"earliest arrival {in_delays['min'][0]:.3f} ns where the driving side keeps {earliest:.3f} ns")
    if driving["period"] != receiving["period"]:
        faults.append("the two sides have different periods")
    return (driving_share, receiving_share, wanted), faults


def check_unit_cuts(wiring, rows, split_units, expected, skew_bound, listing):
    """Shares of every bit of every cut between two units, paired through the top's wiring with the units as boxes.

    split_units maps a unit laid out in parts to the sides of each bit of its
    ports and to its ports' bit numbers. expected names the units and split
    units that the top's wiring must instantiate."""
    problems = []
    if not wiring.is_file():
        return [f"{wiring} is missing, so the cuts between units are not checked"]
    sys.path.insert(0, str(Path(__file__).parent))
    import carve
    module = carve.Module(wiring.read_text())
    nets = {}
    unplaced = set()
    homeless = {}
    unpaired = {}
    placed = set()
    for statement in module.statements:
        instance = carve.parse_instance(statement)
        if not instance:
            continue
        cell, _, pins, _ = instance
        placed.add(cell)
        if cell in rows:
            ports = bit_indices(rows[cell]["ports"])
        elif cell in split_units:
            ports = split_units[cell]["ports"]
            if ports is None:
                problems.append(f"{cell}: the rest has no layout result, so the widths of its ports are not "
                                f"known and its cuts with other units are not checked")
                continue
        else:
            unplaced.add(cell)
            continue
        for pin, expression in pins.items():
            if pin in KEPT_CLOCKS:
                continue
            bits = module.bits_of(expression)
            if not bits:
                continue
            # Each bit is paired by its number, which holds only where the
            # unit's own layout has the pin at the width that the top wires.
            fault = width_fault(ports, pin, len(bits))
            if fault:
                unpaired[(cell, pin)] = fault
                continue
            for index, bit in enumerate(bits):
                if bit[0] != "net":
                    continue
                if cell in rows:
                    name = unit_side(rows, cell, pin, len(bits), index)
                    sides = [(cell, name)] if name else []
                else:
                    top = pin if len(bits) == 1 else f"{pin}[{len(bits) - 1 - index}]"
                    sides = split_units[cell]["sides"].get(top, [])
                if not sides:
                    homeless[(cell, pin)] = homeless.get((cell, pin), 0) + 1
                # A part's own direction decides, because a part may read
                # an output of the whole unit that another part drives.
                for unit, name in sides:
                    role = "drivers" if rows[unit]["applied"]["delays"][name]["direction"] == "output" else "receivers"
                    nets.setdefault(bit[1:], {"drivers": [], "receivers": []})[role].append((unit, name))

    # Every driving bit against every receiving bit on its net
    groups = {}
    for sides in nets.values():
        for driver_unit, driver in sides["drivers"]:
            for receiver_unit, receiver in sides["receivers"]:
                key = (driver_unit, bus(driver), receiver_unit, bus(receiver))
                group = groups.setdefault(key, {"drivers": set(), "receivers": set(), "shares": set(), "failed": []})
                group["drivers"].add(driver)
                group["receivers"].add(receiver)
                shares, faults = cut_bit(rows[driver_unit]["applied"], rows[receiver_unit]["applied"],
                                         rows[driver_unit]["applied"]["delays"][driver],
                                         rows[receiver_unit]["applied"]["delays"][receiver], skew_bound)
                if shares:
                    group["shares"].add(tuple(round(share, 4) for share in shares))
                if faults:
                    group["failed"].append(f"{driver} -> {receiver} ({', '.join(faults)})")

    print("cuts between units, bit by bit: driving share + receiving share = one period less the cut's uncertainty")
    for (driver_unit, driver_bus, receiver_unit, receiver_bus), group in sorted(groups.items()):
        shares = group["shares"]
        pairs = f"{len(group['drivers'])}/{len(group['receivers'])} bits"
        line = (f"  {driver_unit} {driver_bus} -> {receiver_unit} {receiver_bus}, {pairs}: "
                f"{'/'.join(sorted({f'{share[0]:.3f}' for share in shares}))} + "
                f"{'/'.join(sorted({f'{share[1]:.3f}' for share in shares}))} ns, "
                f"want {'/'.join(sorted({f'{share[2]:.3f}' for share in shares}))} ns")
        failed = group["failed"]
        if failed:
            line += f", {len(failed)} bits FAIL"
        print(line)
        listing.append(line.strip() + ("" if failed else " ok"))
        listing += [f"    FAIL {text}" for text in sorted(failed)]
        if failed:
            problems.append(f"cut {driver_unit} {driver_bus} -> {receiver_unit} {receiver_bus}: {len(failed)} bits "
                            f"fail, such as {'; '.join(sorted(failed)[:3])}")
    for (cell, pin), fault in sorted(unpaired.items()):
        problems.append(f"{cell} {pin}: {fault}, so its bits are not paired with other units")
    for (cell, pin), count in sorted(homeless.items()):
        problems.append(f"{cell} {pin}: {count} bits on no port of a laid-out unit or part")
    for cell in sorted(unplaced):
        problems.append(f"{cell} has no layout result, so its cuts with other units are not checked")
    for cell in sorted(set(expected) - placed):
        problems.append(f"{cell} has no instance in {wiring}, so its cuts with other units are not checked")
    if not groups:
        problems.append(f"{wiring}: no cut between two laid-out units found")
    return problems


def check_ports(unit, figures, listing):
    """Both delays on every port but the clock, each counted from the unit's reference."""
    problems = []
    applied = figures["applied"]
    reference = figures["reference"]
    if figures["registers"] > 0 and reference is None:
        problems.append(f"{unit}: no reference register for its port delays")
    if figures["registers"] == 0 and reference is not None:
        problems.append(f"{unit}: port delays count from {reference} in a unit without registers")
    unbudgeted = {"max": [], "min": []}
    other_origin = []
    for port, direction in sorted(figures["ports"].items()):
        if port == applied["clock_port"]:
            continue
        entry = applied["delays"].get(port, {})
        if entry and entry["direction"] != direction:
            problems.append(f"{unit}: {port} is an {direction} with {entry['direction']} delays")
        for min_max in ("max", "min"):
            if min_max not in entry:
                unbudgeted[min_max].append(port)
            elif entry[min_max][1] != reference:
                other_origin.append(f"{port} ({min_max} from {entry[min_max][1] or 'the ideal clock'})")
        listing.append(f"{unit} {direction} {port}: " + ", ".join(
            f"{min_max} {entry[min_max][0]:.4f}" if min_max in entry else f"no {min_max}"
            for min_max in ("max", "min")) + f", from {reference or 'the ideal clock'}")
    for min_max, ports in unbudgeted.items():
        if ports:
            problems.append(f"{unit}: {len(ports)} ports without a {min_max}imum delay, such as "
                            + ", ".join(ports[:4]))
    if other_origin:
        problems.append(f"{unit}: {len(other_origin)} port delays not counted from the unit's reference, such as "
                        + ", ".join(other_origin[:4]))
    stray = sorted(set(applied["delays"]) - set(figures["ports"]))
    if stray:
        problems.append(f"{unit}: delays on {len(stray)} names that are not ports, such as {', '.join(stray[:4])}")
    return problems


def check_reference(unit, figures, skew_bound):
    """The reference's arrival at both corners, and where it lies among the flops at the ports."""
    problems = []
    # A flop's place among the others matters only against the skew bound,
    # so the middle half is widened by a tenth of it on either side.
    margin = skew_bound / 10
    if figures["reference"] is None:
        return problems
    for corner, edge, name in (("slow", 1, "late"), ("fast", 0, "early")):
        arrival = figures[("reference_arrival", corner)]
        flops = figures[("port_flops", corner)]
        if arrival is None:
            problems.append(f"{unit}: no arrival of its reference at the {corner} corner")
            continue
        if flops is None:
            problems.append(f"{unit}: no flop at its ports at the {corner} corner")
            continue
        count, lowest, lower, median, upper, highest = flops
        print(f"  {unit} {corner}: reference {arrival[0]:.3f} early, {arrival[1]:.3f} late; {count} flops at the "
              f"ports, {name} {lowest:.3f} / {lower:.3f} / {median:.3f} / {upper:.3f} / {highest:.3f} ns "
              f"(least, quartiles, most)")
        if not lower - margin - TOLERANCE <= arrival[edge] <= upper + margin + TOLERANCE:
            problems.append(f"{unit}: reference {name} at the {corner} corner {arrival[edge]:.3f} ns, more than "
                            f"{margin:.3f} ns outside the middle half of the flops at its ports "
                            f"({lower:.3f} to {upper:.3f} ns)")
    return problems


def package_values(paths, defines):
    """Integer localparams, enum widths and packed structs of packages, with ifdef branches taken for the defines."""
    values = {"$clog2": lambda value: max(0, (int(value) - 1).bit_length())}
    types = {}
    taking = [True]
    text = "\n".join(re.sub(r"//[^\n]*", "", path.read_text()) for path in paths)
    for line in text.splitlines():
        words = line.split()
        if words[:1] in (["`ifdef"], ["`ifndef"]):
            taking.append(taking[-1] and ((words[1] in defines) == (words[0] == "`ifdef")))
        elif words[:1] == ["`else"]:
            taking[-1] = not taking[-1] and taking[-2]
        elif words[:1] == ["`endif"]:
            taking.pop()
        elif words[:1] in (["`elsif"], ["`define"], ["`undef"]):
            raise ReportError(f"{words[0]} in a package is not read by the report")
        elif taking[-1]:
            match = re.match(r"^\s*localparam\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*([^;]+);", line)
            if match:
                expression = re.sub(r"\$clog2", "clog2", match.group(2))
                try:
                    values[match.group(1)] = int(eval(expression, {"__builtins__": {}},
                                                      {"clog2": values["$clog2"], **values}))
                except Exception:
                    pass
    structs = {}
    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        structs[match.group(2)] = [field.split() for field in match.group(1).split(";") if field.strip()]
    for match in re.finditer(r"typedef\s+enum\s+logic\s*\[(\d+):0\][^}]*\}\s*(\w+)\s*;", text, re.S):
        types[match.group(2)] = int(match.group(1)) + 1
    return values, types, structs


def answer_layout(packages, defines):
    """Lanes of the lookup answer, the bits above the status field in each, and the status field's width."""
    values, types, structs = package_values(packages, defines)
    package = " and ".join(str(path) for path in packages)
    fields = structs.get("l2_lookup_resp_t")
    if not fields or "L2_LANES" not in values:
        raise ReportError(f"{package}: no l2_lookup_resp_t or L2_LANES")
    above = 0
    for field in fields:
        kind, name = field[0], field[-1]
        if name == "status":
            if kind not in types:
                raise ReportError(f"{package}: width of the answer's status type {kind} not found")
            return values["L2_LANES"], above, types[kind]
        if kind != "logic":
            raise ReportError(f"{package}: answer field {name} above the status is of type {kind}")
        width = 1
        if len(field) == 3:
            bounds = re.fullmatch(r"\[(\w+)-1:0\]", field[1])
            if not bounds or bounds.group(1) not in values:
                raise ReportError(f"{package}: width of the answer field {name} not understood")
            width = values[bounds.group(1)]
        above += width
    raise ReportError(f"{package}: no status field in l2_lookup_resp_t")


def check_answer(unit, figures, package, defines, times, skew_bound, sides):
    """The two status bits of each lane of the lookup answer at the status time, every other bit at the entry's.

    Adds each direction of the answer port that the unit has to sides."""
    problems = []
    applied = figures["applied"]
    for direction, name in (("output", "l2_tlb_lookup_resp_o"), ("input", "l2_tlb_lookup_resp_i")):
        width = sum(1 for port in figures["ports"] if port.startswith(name + "["))
        if width == 0:
            continue
        sides.add(direction)
        lanes, above, status_bits = answer_layout(package, defines)
        if width % lanes:
            problems.append(f"{unit}: {name} has {width} bits, not a whole number of {lanes} lanes")
            continue
        lane = width // lanes
        status_low = lane - above - status_bits
        path_time = applied["period"] - applied["setup"]
        extra = skew_bound if figures["reference"] is not None and direction == "input" else 0.0
        wrong = []
        for bit in range(width):
            delay = applied["delays"].get(f"{name}[{bit}]", {}).get("max")
            kind = "status" if status_low <= bit % lane < status_low + status_bits else "entry"
            wanted = times[kind] + extra if direction == "input" else path_time - times[kind]
            if delay is None or abs(delay[0] - wanted) > TOLERANCE:
                wrong.append(f"{bit} ({kind}, {'none' if delay is None else f'{delay[0]:.3f}'} for {wanted:.3f})")
        print(f"  {unit} {name}: {lanes} lanes of {lane} bits, status at lane bits {status_low} to "
              f"{status_low + status_bits - 1} from {times['status']:.2f} ns, the rest from {times['entry']:.2f} ns"
              + (f", {len(wrong)} bits wrong" if wrong else ""))
        if wrong:
            problems.append(f"{unit}: {len(wrong)} bits of {name} with the wrong delay, such as {', '.join(wrong[:4])}")
    return problems


def check_skew(rows, skew_bound):
    """Spread of the units' references, and the skew left when the block's tree balances them."""
    timed = {unit: figures for unit, figures in rows.items()
             if figures["reference"] is not None
             and all(figures[("reference_arrival", corner)] is not None for corner in CORNERS)}
    if not timed:
        return ["no unit has a reference arrival at both corners, so the skew between units is not checked"]
    print("reference insertion delay of each unit, early and late, at both corners")
    for unit, figures in sorted(timed.items()):
        slow, fast = (figures[("reference_arrival", corner)] for corner in CORNERS)
        print(f"  {unit:>16}  slow {slow[0]:.3f} {slow[1]:.3f}  fast {fast[0]:.3f} {fast[1]:.3f}  "
              f"{figures['reference']}")
    late = {unit: figures[("reference_arrival", "slow")][1] for unit, figures in timed.items()}
    early = {unit: figures[("reference_arrival", "fast")][0] for unit, figures in timed.items()}
    print(f"  spread between units: {max(late.values()) - min(late.values()):.3f} ns late at the slow corner, "
          f"{max(early.values()) - min(early.values()):.3f} ns early at the fast corner")
    # We take it that the block's tree balances the references at the slow
    # corner, with delay that scales between the corners like the tree of
    # the unit with the latest reference.
    latest = max(late, key=late.get)
    scale = early[latest] / late[latest]
    residuals = {unit: early[unit] - scale * late[unit] for unit in timed}
    skew = max(residuals.values()) - min(residuals.values())
    print(f"  skew between the units' references at the fast corner, balanced at the slow one: {skew:.3f} ns "
          f"(bound {skew_bound:.3f} ns; least {min(residuals, key=residuals.get)}, "
          f"most {max(residuals, key=residuals.get)})")
    if skew > skew_bound + TOLERANCE:
        return [f"skew between the units' references {skew:.3f} ns, over the bound of {skew_bound:.3f} ns"]
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="layout folder with one folder per unit")
    parser.add_argument("--sdc", type=Path, required=True, help="constraints that state the skew bound and answer times")
    parser.add_argument("--package", type=Path, action="append", required=True,
                        help="package that defines the lookup answer and the L2 lanes")
    parser.add_argument("--reduced", action="append", default=[], help="unit laid out at the reduced sizes")
    parser.add_argument("--reduced-define", default="", help="define that selects the reduced sizes")
    parser.add_argument("--define", action="append", default=[], help="define that every layout's synthesis sets")
    parser.add_argument("--pass", dest="pass_file", type=Path, required=True,
                        help="token of the latest pass, which every stage of every unit must carry")
    parser.add_argument("--cut-rest", action="append", default=[],
                        help="rest of a unit laid out in parts, whose cuts are checked")
    parser.add_argument("--wiring", type=Path, required=True,
                        help="netlist of the top with every unit as a box, which pairs the cuts between units")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "setup slow", "hold slow", "setup fast", "hold fast", "cells", "macros",
              "area um2", "DRC", "unrouted", "slew/cap/fo", "equivalence")
    print("  ".join(f"{title:>11}" for title in header))
    problems = []
    rows = {}
    token = args.pass_file.read_text().strip() if args.pass_file.is_file() else None
    try:
        stated = stated_constraints(args.sdc)
        if abs(stated["period"] - REQUIRED_PERIOD) > TOLERANCE:
            problems.append(f"{args.sdc}: {period_fault(stated['period'])}")
    except ReportError as error:
        problems.append(str(error))
        stated = None
    for unit in args.units:
        try:
            if token is None:
                raise ReportError(f"{args.pass_file} is missing, so no unit ran in a pass of the layout")
            figures = unit_row(args.dir / unit, unit, token)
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
        problems += failures(unit, figures, stated)

    try:
        skew_bound = stated_figure(args.sdc, "skew_bound")
        times = {"status": stated_figure(args.sdc, "answer_status_time"),
                 "entry": stated_figure(args.sdc, "answer_entry_time")}
    except ReportError as error:
        problems.append(str(error))
        skew_bound = times = None

    # Port delays and references of every unit
    listing = []
    answer_sides = set()
    print("port delays of each unit, counted from its reference register, and where that lies")
    for unit, figures in rows.items():
        problems += check_ports(unit, figures, listing)
        if skew_bound is not None:
            problems += check_reference(unit, figures, skew_bound)
        if times is not None:
            defines = set(args.define) | ({args.reduced_define} if unit in args.reduced else set())
            try:
                problems += check_answer(unit, figures, args.package, defines, times, skew_bound, answer_sides)
            except ReportError as error:
                problems.append(str(error))
    if times is not None:
        for direction in sorted({"input", "output"} - answer_sides):
            problems.append(f"no laid-out unit has the L2 answer's {direction}, so its status bits are not checked")
    (args.dir / "ports.txt").write_text("\n".join(listing) + "\n")
    print(f"every port's delays and reference are listed in {args.dir / 'ports.txt'}")
    if skew_bound is not None:
        problems += check_skew(rows, skew_bound)

    # Cuts between units, and inside units laid out in parts
    if skew_bound is not None:
        listing = []
        split_units = {}
        parts = set(args.cut_rest)
        for rest in args.cut_rest:
            carve_path = args.dir / rest / "synth" / "carve.json"
            if carve_path.is_file():
                carve = json.loads(carve_path.read_text())
                split_units[carve["module"]] = {"sides": split_map(rows, rest, carve),
                                                "ports": split_ports(rows, rest, carve)}
                parts |= {instance["cell"] for instance in carve["instances"]}
        # Every unit but a part or piece of another, laid out or not, is a box of the top.
        expected = (set(args.units) - parts) | set(split_units)
        problems += check_unit_cuts(args.wiring, rows, split_units, expected, skew_bound, listing)
        for rest in args.cut_rest:
            carve_path = args.dir / rest / "synth" / "carve.json"
            if rest not in rows or not carve_path.is_file():
                problems.append(f"{rest}: no layout result or no map of its cut ports, so its cuts are not checked")
                continue
            carve = json.loads(carve_path.read_text())
            parts = sorted({instance["cell"] for instance in carve["instances"]})
            absent = [part + ("" if part in args.units else " (not in the list of units)")
                      for part in parts if part not in rows]
            if absent:
                problems.append(f"{rest}: no layout result of its parts {', '.join(absent)}, so its cuts are "
                                f"not checked")
                continue
            problems += check_cuts(rest, rows, carve, skew_bound, listing)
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
