#!/usr/bin/env python3
"""Draw RTL lines for mutation testing and add them to mutants.tsv."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
SEED = b"poggio-mmu mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
HEADER = """\
# Deliberate test bugs for mutation testing, never a switch in the product. run.py
# applies each row to a copy of rtl/ in build/mutants/<id>/ and runs the named test
# against that copy, so the design itself never holds them. A row proved equivalent is
# applied to check its line but not run. Rows are drawn once by draw.py. A decided row
# (killed, proved or waived) leaves only when its line is gone or it does not build, and
# draw.py then adds as many rows in the same unit, so that 30 drawn rows stay live. A row
# that is not decided never leaves: when its line goes, its own fault is put on the line
# that now does the same job, and it stays beside the 30 drawn rows. The old and new
# columns hold the whole line without indentation, test is bench:testcase, and status is
# new, killed, survived, no result, timeout, line gone, "equivalent: proof" or "waived:
# reason".
"""

# One-line fault operators, in the order they are tried
OPERATORS = [
    ("equal to not equal", r"(?<![=!<>])==(?!=)", "!="),
    ("not equal to equal", r"!=(?!=)", "=="),
    ("and to or", r"&&", "||"),
    ("or to and", r"\|\|", "&&"),
    ("less to less or equal", r"(?<![<=!])<(?![<=])", "<="),
    ("greater to greater or equal", r"(?<![-=>|])>(?![>=])", ">="),
    ("greater or equal to greater", r"(?<![<>=!])>=", ">"),
    ("increment to decrement", r"\+(?=\s*(?:\d*'[dDhHbB])?0*1\b)", "-"),
    ("one to zero", r"1'b1|(?<![\w'])'1\b", None),
    ("zero to one", r"1'b0|(?<![\w'])'0\b", None),
    ("drop an enable term", r"\s*&&\s*!?[A-Za-z_][\w.]*(?:\[[^\]]*\])?(?=\s*[)&|;?])", ""),
    ("invert a condition", r"\bif\s*\(", None),
]

DECLARATION = re.compile(
    r"^\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|int|parameter|localparam|typedef|"
    r"import|package|endpackage|function|endfunction|task|endtask|`|assert|assume|cover|property|"
    r"endproperty|sequence|endsequence|\$)")
# Modules that belong to a unit without sharing its name
SUBMODULES = {
    "pgo_l1_tlb": ["pgo_l1_*.sv"],
    "pgo_l2tlb": ["pgo_l2_*.sv", "pgo_ram_2p.sv"],
}

CONTROL = re.compile(r"\b(if|case|casez|unique|priority)\b|\?|valid|ready|state|enable|_en\b|_en_|"
                     r"busy|done|stall|flush|grant|pending")


def invert_condition(code, start):
    depth = 0
    for index in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return code[:start] + "(!" + code[start:index + 1] + ")" + code[index + 1:]
    return None


def mutate(code, operator):
    name, pattern, replacement = operator
    match = re.search(pattern, code)
    if not match:
        return None
    if name == "invert a condition":
        return invert_condition(code, match.end() - 1)
    if replacement is None:
        # Only the value digit flips, so that 1'b1 becomes 1'b0 and keeps its width
        replacement = match.group()[:-1] + ("0" if name == "one to zero" else "1")
    return code[:match.start()] + replacement + code[match.end():]


def logic_lines(path):
    """Yield (number, text, code) for lines that hold logic, comments removed."""
    in_comment = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0]
        if code.strip() and text.startswith(code) and not DECLARATION.match(code):
            yield number, text, code


def unit_files(unit):
    """A unit's own RTL files, without packages, the top level or the bound checkers."""
    patterns = [f"{unit}.sv", f"{unit}_*.sv"] + SUBMODULES.get(unit, [])
    files = set()
    for pattern in patterns:
        files |= {path for path in Path("rtl").glob(pattern)
                  if not path.name.endswith("_pkg.sv") and path.name != "pgo_top.sv"}
    return sorted(files)


def candidates(units):
    found = []
    for unit in units:
        files = unit_files(unit)
        if not files:
            sys.exit(f"no RTL file for unit {unit}")
        for path in files:
            for number, text, code in logic_lines(path):
                if any(mutate(code, operator) for operator in OPERATORS):
                    found.append((unit, str(path), number, text, code))
    return found


def shuffled(items):
    """Order items with shuf, whose random source is fixed so that a draw repeats."""
    with tempfile.NamedTemporaryFile() as source:
        block = hashlib.sha256(SEED).digest()
        for _ in range(1 << 15):
            source.write(block)
            block = hashlib.sha256(block).digest()
        source.flush()
        keys = "\n".join(str(index) for index in range(len(items)))
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input=keys, text=True,
                               capture_output=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def header_text():
    """The table's own comment lines, or the default ones for a new table."""
    if not TABLE.exists():
        return HEADER
    lines = [line for line in TABLE.read_text().splitlines() if line.startswith("#")]
    return "\n".join(lines) + "\n" if lines else HEADER


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("units", nargs="+", help="RTL units, such as pgo_l2tlb")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in candidates(args.units) if (item[1], item[3].strip()) not in taken]
    control = shuffled([item for item in pool if CONTROL.search(item[4])])
    data = shuffled([item for item in pool if not CONTROL.search(item[4])])

    # Half from control logic, the rest from the datapath, topped up from either side
    wanted = (args.count + 1) // 2
    drawn = control[:wanted] + data[:args.count - wanted]
    drawn += (control[wanted:] + data[args.count - wanted:])[:args.count - len(drawn)]
    if len(drawn) < args.count:
        sys.exit(f"only {len(drawn)} lines left to draw")

    next_id = max((int(row["id"].lstrip("m")) for row in rows), default=0) + 1
    for offset, (unit, path, number, text, code) in enumerate(drawn):
        index = next_id + offset
        for step in range(len(OPERATORS)):
            new_code = mutate(code, OPERATORS[(index + step) % len(OPERATORS)])
            if new_code:
                break
        rows.append(dict(id=f"m{index:02d}", unit=unit, file=path, line=str(number), old=text.strip(),
                         new=(new_code + text[len(code):]).strip(), test="-", status="new"))

    body = ["\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text(header_text() + "\n".join(body) + "\n")
    print(f"{len(drawn)} rows added to {TABLE}")


if __name__ == "__main__":
    main()
