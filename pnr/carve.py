#!/usr/bin/env python3
"""Cut black-box instances out of a flat gate netlist as ports, and put them back."""

import argparse
import json
import re
import sys
from pathlib import Path

IDENT = r"(?:\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)"
CONSTANT = re.compile(r"^(\d+)'([bhd])([0-9a-fA-FxXzZ_]+)$")
BUFFER = ("sg13g2_buf_1", "A", "X")
TIE_LOW = ("sg13g2_tielo", "L_LO")
TIE_HIGH = ("sg13g2_tiehi", "L_HI")
KEPT_PINS = ("clk_i", "rst_ni")


class NetlistError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def split_statements(body):
    # Escaped names end at white space and may hold ';', so statements are cut with that in mind
    statements = []
    current = []
    index = 0
    while index < len(body):
        char = body[index]
        if char == "\\":
            end = index
            while end < len(body) and not body[end].isspace():
                end += 1
            current.append(body[index:end])
            index = end
            continue
        if char == ";":
            statements.append("".join(current).strip())
            current = []
        else:
            current.append(char)
        index += 1
    tail = "".join(current).strip()
    return statements, tail


def net_name(name):
    name = name.strip()
    return name[1:].rstrip() if name.startswith("\\") else name


def written_name(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\" + name + " "


class Module:
    """A flat module: header ports, declarations with widths, and statements."""

    def __init__(self, text):
        text = strip_comments(text)
        match = re.search(r"\bmodule\s+(" + IDENT + r")\s*\((.*?)\)\s*;", text, flags=re.S)
        if not match:
            raise NetlistError("no module header found")
        self.name = net_name(match.group(1))
        self.header = [net_name(port) for port in match.group(2).split(",") if port.strip()]
        end = text.find("endmodule", match.end())
        if end < 0:
            raise NetlistError("no endmodule found")
        self.prefix = text[: match.start()]
        statements, tail = split_statements(text[match.end():end])
        if tail:
            raise NetlistError(f"text after the last statement: {tail[:60]!r}")
        self.statements = statements
        self.widths = {}
        self.directions = {}
        for statement in statements:
            declared = re.match(r"^(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(.*)$", statement, flags=re.S)
            if declared:
                kind = declared.group(1)
                bounds = (int(declared.group(2)), int(declared.group(3))) if declared.group(2) else None
                for name in declared.group(4).split(","):
                    name = net_name(name)
                    if name:
                        self.widths[name] = bounds
                        if kind != "wire":
                            self.directions[name] = kind

    def bits_of(self, expression):
        """Bits of a pin expression, most significant first, as net bits or constants."""
        expression = expression.strip()
        if not expression:
            return []
        if expression.startswith("{"):
            if not expression.endswith("}"):
                raise NetlistError(f"unbalanced concatenation {expression!r}")
            bits = []
            for part in split_concatenation(expression[1:-1]):
                bits += self.bits_of(part)
            return bits
        constant = CONSTANT.match(expression.replace(" ", ""))
        if constant:
            width = int(constant.group(1))
            base = {"b": 2, "h": 16, "d": 10}[constant.group(2)]
            digits = constant.group(3).replace("_", "")
            if re.search(r"[xXzZ]", digits):
                raise NetlistError(f"unknown bits in {expression!r}")
            value = int(digits, base)
            return [("const", (value >> bit) & 1, None) for bit in reversed(range(width))]
        selected = re.match(r"^(" + IDENT + r")\s*\[(\d+)(?::(\d+))?\]$", expression)
        if selected:
            name = net_name(selected.group(1))
            high = int(selected.group(2))
            low = int(selected.group(3)) if selected.group(3) else high
            step = -1 if high >= low else 1
            return [("net", name, bit) for bit in range(high, low + step, step)]
        name = net_name(expression)
        bounds = self.widths.get(name)
        if bounds is None:
            return [("net", name, None)]
        high, low = bounds
        step = -1 if high >= low else 1
        return [("net", name, bit) for bit in range(high, low + step, step)]


def split_concatenation(text):
    parts = []
    depth = 0
    current = []
    index = 0
    while index < len(text):
        char = text[index]
        if char == "\\":
            end = index
            while end < len(text) and not text[end].isspace():
                end += 1
            current.append(text[index:end] + " ")
            index = end
            continue
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        if char == "," and depth == 0:
            parts.append("".join(current))
            current = []
        else:
            current.append(char)
        index += 1
    parts.append("".join(current))
    return [part.strip() for part in parts if part.strip()]


def parse_instance(statement):
    # A box built from a parameterized module is marked, so that the restore can name its module.
    match = re.match(r"^(" + IDENT + r")(?:\s+|\s*(#\s*\(.*?\)\)\s*))(" + IDENT + r")\s*\((.*)\)$", statement, flags=re.S)
    if not match:
        return None
    parameters = (match.group(2) or "").strip()
    pins = {}
    for pin in re.finditer(r"\.([A-Za-z_][A-Za-z0-9_$]*)\s*\(", match.group(4)):
        depth = 1
        index = pin.end()
        while depth:
            if match.group(4)[index] == "(":
                depth += 1
            elif match.group(4)[index] == ")":
                depth -= 1
            index += 1
        pins[pin.group(1)] = match.group(4)[pin.end():index - 1].strip()
    return net_name(match.group(1)), net_name(match.group(3)), pins, parameters


def bit_text(bit):
    kind, value, index = bit
    if kind == "const":
        return f"1'b{value}"
    return written_name(value) + ("" if index is None else f"[{index}]")


def carve(netlist, boxes, directions, map_path):
    module = Module(netlist.read_text())
    top_ports = set(module.header)
    kept = []
    carved = {}
    for statement in module.statements:
        instance = parse_instance(statement)
        if instance and instance[0] in boxes:
            carved[instance[1]] = instance
        else:
            kept.append(statement)
    missing = set(boxes) - {instance[0] for instance in carved.values()}
    if missing:
        raise NetlistError(f"no instance of {', '.join(sorted(missing))} in {netlist}")

    # Nets that the remaining cells read or drive, to know which box outputs are still needed
    used = set()
    for statement in kept:
        instance = parse_instance(statement)
        if instance:
            for expression in instance[2].values():
                used.update(bit[1:] for bit in module.bits_of(expression) if bit[0] == "net")

    def top_port_of(bit):
        return bit[1] in top_ports

    # An output of the module stays a port of the rest unless the boxes drive
    # every bit of it. Box-driven bits of the others are cut like inner nets.
    box_driven = {}
    for cell, _, pins, _ in carved.values():
        for pin, expression in pins.items():
            if pin in KEPT_PINS or directions.get(cell, {}).get(pin) != "output":
                continue
            for bit in module.bits_of(expression):
                if bit[0] == "net" and top_port_of(bit) and module.directions.get(bit[1]) == "output":
                    box_driven.setdefault(bit[1], set()).add(bit[2])

    def bit_count(name):
        bounds = module.widths.get(name)
        return 1 if bounds is None else abs(bounds[0] - bounds[1]) + 1

    whole = {name for name, bits in box_driven.items() if len(bits) == bit_count(name)}

    new_ports = []
    added = []
    removed_outputs = set()
    record = {"module": module.name, "instances": []}
    count = 0
    for instance_name, (cell, _, pins, parameters) in sorted(carved.items()):
        entry = {"cell": cell, "name": instance_name, "parameters": parameters, "pins": {}}
        for pin, expression in pins.items():
            bits = module.bits_of(expression)
            if pin in KEPT_PINS or not bits:
                entry["pins"][pin] = [bit_text(bit) for bit in bits]
                continue
            direction = directions.get(cell, {}).get(pin)
            if direction is None:
                raise NetlistError(f"direction of {cell}.{pin} is not known")
            # Generate-loop names such as gen_walker[0].u_walker become plain identifiers.
            port = f"{'from' if direction == 'output' else 'to'}_{re.sub(r'[^A-Za-z0-9_]', '_', instance_name)}_{pin}"
            port_bits = []
            for bit in bits:
                # Bits on the module's own ports stay connected to them
                if bit[0] == "net" and top_port_of(bit) and direction == "output" and bit[1] in box_driven \
                        and bit[1] not in whole:
                    port_bits.append(bit)
                    continue
                if bit[0] == "const" or top_port_of(bit):
                    if direction == "output" and bit[0] == "net":
                        removed_outputs.add(bit[1])
                        if bit[1:] in used:
                            port_bits.append(bit)
                            continue
                    port_bits.append(None)
                    continue
                port_bits.append(bit)
            width = sum(1 for bit in port_bits if bit is not None)
            texts = []
            index = width - 1
            for bit, original in zip(port_bits, bits):
                if bit is None:
                    texts.append(bit_text(original))
                    continue
                port_bit = f"{port}[{index}]"
                texts.append(port_bit)
                count += 1
                if direction == "output":
                    added.append(f"{BUFFER[0]} carve_{count} ( .{BUFFER[1]}({port_bit}), .{BUFFER[2]}({bit_text(bit)}) )")
                else:
                    added.append(f"{BUFFER[0]} carve_{count} ( .{BUFFER[1]}({bit_text(bit)}), .{BUFFER[2]}({port_bit}) )")
                index -= 1
            if width:
                new_ports.append((direction, port, width))
            entry["pins"][pin] = texts
        record["instances"].append(entry)

    # Outputs of the module that only a carved box drove leave the header
    dropped = sorted(name for name in removed_outputs if module.directions.get(name) == "output")
    record["dropped_outputs"] = {name: module.widths.get(name) for name in dropped}
    record["ports"] = [{"direction": direction, "name": port, "width": width} for direction, port, width in new_ports]

    header = [port for port in module.header if port not in dropped] + [port for _, port, _ in new_ports]
    lines = [f"module {written_name(module.name)}(" + ", ".join(written_name(port) for port in header) + ");"]
    for statement in kept:
        declared = re.match(r"^output\s+(?:\[\d+:\d+\]\s+)?(.*)$", statement, flags=re.S)
        if declared and net_name(declared.group(1)) in dropped:
            statement = "wire " + statement[len("output"):].strip()
        lines.append("  " + statement + " ;")
    for direction, port, width in new_ports:
        lines.append(f"  {'input' if direction == 'output' else 'output'} [{width - 1}:0] {port};")
    lines += ["  " + statement + " ;" for statement in added]
    lines.append("endmodule")
    map_path.write_text(json.dumps(record, indent=1) + "\n")
    return "\n".join(lines) + "\n"


def reference_cells(reference, names):
    """Module name of each named instance in the reference netlist."""
    cells = {}
    if reference is None:
        return cells
    wanted = {written_name(name).strip(): name for name in names}
    for line in reference.read_text().splitlines():
        words = line.split()
        if len(words) >= 2 and words[1] in wanted:
            cells[wanted[words[1]]] = words[0]
    return cells


def restore(netlist, map_path, reference=None):
    record = json.loads(map_path.read_text())
    # The reference gives a parameterized box a module name of its own, and
    # the restored netlist must name the same module.
    parameterized = [entry["name"] for entry in record["instances"] if entry.get("parameters")]
    renamed = reference_cells(reference, parameterized)
    missing = set(parameterized) - set(renamed)
    if missing:
        raise NetlistError(f"no module name in the reference for {', '.join(sorted(missing))}")
    module = Module(netlist.read_text())
    new_ports = {port["name"] for port in record["ports"]}
    header = [port for port in module.header if port not in new_ports]
    header += list(record["dropped_outputs"])
    lines = [f"module {written_name(module.name)}(" + ", ".join(written_name(port) for port in header) + ");"]
    for statement in module.statements:
        declared = re.match(r"^(input|output)\s+(?:\[\d+:\d+\]\s+)?(.*)$", statement, flags=re.S)
        if declared and net_name(declared.group(2)) in new_ports:
            statement = "wire " + statement[len(declared.group(1)):].strip()
        declared = re.match(r"^wire\s+(?:\[(\d+):(\d+)\]\s+)?(.*)$", statement, flags=re.S)
        if declared and net_name(declared.group(3)) in record["dropped_outputs"]:
            statement = "output " + statement[len("wire"):].strip()
        lines.append("  " + statement + " ;")
    for name, bounds in record["dropped_outputs"].items():
        if name not in module.widths:
            lines.append(f"  output {'[%d:%d] ' % tuple(bounds) if bounds else ''}{written_name(name)};")
    for entry in record["instances"]:
        pins = []
        for pin, texts in entry["pins"].items():
            pins.append(f".{pin}({{ {', '.join(texts)} }})" if texts else f".{pin}()")
        cell = renamed.get(entry["name"], entry["cell"])
        lines.append(f"  {cell} {written_name(entry['name'])} ( " + ", ".join(pins) + " );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def box_directions(sources, boxes):
    """Port directions of each box from its RTL, by the ports' _i and _o names."""
    directions = {}
    for source in sources:
        text = strip_comments(Path(source).read_text())
        for match in re.finditer(r"\bmodule\s+(\w+)", text):
            if match.group(1) in boxes:
                end = text.find(");", match.end())
                ports = re.findall(r"\b(input|output)\b[^,;]*?\b(\w+)\s*(?:,|$)", text[match.end():end] + ",", flags=re.M)
                directions[match.group(1)] = {name: direction for direction, name in ports}
    missing = set(boxes) - set(directions)
    if missing:
        raise NetlistError(f"no RTL module for {', '.join(sorted(missing))}")
    return directions


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    cut = commands.add_parser("cut", help="replace the boxes by ports")
    cut.add_argument("--box", action="append", required=True)
    cut.add_argument("--rtl", nargs="+", required=True, help="RTL files that define the boxes")
    back = commands.add_parser("restore", help="put the boxes back in place of their ports")
    back.add_argument("--reference", type=Path, help="reference netlist that names the parameterized boxes")
    for command in (cut, back):
        command.add_argument("--map", type=Path, required=True)
        command.add_argument("netlist", type=Path)
        command.add_argument("output", type=Path)
    args = parser.parse_args()
    try:
        if args.command == "cut":
            text = carve(args.netlist, args.box, box_directions(args.rtl, args.box), args.map)
        else:
            text = restore(args.netlist, args.map, args.reference)
    except (NetlistError, OSError, KeyError, ValueError) as error:
        print(f"carve: {error}", file=sys.stderr)
        return 1
    args.output.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
