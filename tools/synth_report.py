#!/usr/bin/env python3
"""Check one synthesis run's reports: its figures as a table row, or its negative paths."""

import re
import sys
from pathlib import Path


def fail(unit, reason):
    print(f"{unit}: synthesis check failed: {reason}", file=sys.stderr)
    sys.exit(1)


def group_name(pin):
    """Instance path of a register pin or a port, with generate indexes folded."""
    parts = pin.split("/")[0].split(".")
    if len(parts) == 1:
        return "(port)"
    return re.sub(r"\[\d+\]", "[*]", ".".join(parts[:-1]))


def paths(run, unit):
    """Clock gates and negative endpoints of one run, grouped by the instances at both ends."""
    cells = (run / "cells.txt").read_text()
    negative = run / "negative.txt"
    if not negative.is_file():
        fail(unit, f"{negative} is missing")
    section = re.search(rf"^=== {re.escape(unit)} ===$(.*?)(^=== |\Z)", cells, re.MULTILINE | re.DOTALL)
    if not section:
        fail(unit, "cells.txt has no section for the top")
    gates = 0
    for line in section.group(1).splitlines():
        match = re.match(r"^\s*(\d+)\s+[\d.]+\s+(ICG\S+)$", line)
        if match:
            gates += int(match.group(1))

    # A run with no negative endpoint leaves this one line, and nothing else may stand beside it
    lines = negative.read_text().splitlines()
    if not any(line.strip() for line in lines):
        fail(unit, f"{negative} is empty")
    if [line for line in lines if line.strip()] == ["no path is found"]:
        lines = []

    groups = {}
    count = 0
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("Note:"):
            continue
        match = re.match(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$", line)
        if not match:
            fail(unit, f"negative.txt:{number}: unparsed line '{line}'")
        count += 1
        start = group_name(match.group(3)) if match.group(3) else "(port)"
        key = (start, group_name(match.group(1)))
        worst, number_of = groups.get(key, (0.0, 0))
        groups[key] = (min(worst, float(match.group(2))), number_of + 1)

    print(f"clock_gates {gates}")
    print(f"negative_endpoints {count}")
    print("slack_ps endpoints from to")
    for (start, end), (worst, number_of) in sorted(groups.items(), key=lambda item: item[1][0]):
        print(f"{worst:.1f} {number_of} {start} {end}")


def port_base(name):
    return name.split("[")[0]


def external_ports(top_rtl, unit):
    """Ports of the unit's instances in the top that are wired straight to a port of the top."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", Path(top_rtl).read_text(), flags=re.DOTALL)
    header = re.search(r"\bmodule\s+\w+.*?\)\s*;", text, re.DOTALL)
    top_ports = set(re.findall(r"\b(?:input|output|inout)\b[^,;)]*?(\w+)\s*(?=[,)])", header.group(0)))
    ports = set()
    for instance in re.finditer(rf"\b{re.escape(unit)}\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?\w+\s*\(", text):
        body = text[instance.end():text.index(");", instance.end())]
        for port, signal in re.findall(r"\.(\w+)\s*\(\s*(\w+)\s*\)", body):
            if signal in top_ports:
                ports.add(port)
    return ports


def read_exceptions(path, unit):
    """Ports of the unit excepted from the boundary rule, from the table of the design page's
    Unit boundaries section. A row names the output as ``unit.port`` and must give a reason."""
    section = re.search(r"^Unit boundaries\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", Path(path).read_text(),
                        re.MULTILINE | re.DOTALL)
    if not section:
        fail(unit, f"{path} has no Unit boundaries section")
    rows = re.findall(r"^\s*\* - ``(\w+)\.(\w+)``[^\n]*\n\s+- (\S[^\n]*)", section.group(1), re.MULTILINE)
    if len(rows) != len(re.findall(r"^\s*\* - ``\w+\.", section.group(1), re.MULTILINE)):
        fail(unit, f"{path}: an exception row without a reason")
    return {port for owner, port, _ in rows if owner == unit}


def boundary(run, unit, top_rtl, exception_list):
    """Fail on an output to another unit with a logic cell after its launching register."""
    for name in ("outputs.txt", "output_ports.txt"):
        if not (run / name).is_file():
            fail(unit, f"{run / name} is missing")
    ports = (run / "output_ports.txt").read_text().split()
    if not ports:
        fail(unit, "output_ports.txt lists no port")
    external = external_ports(top_rtl, unit)
    excepted = read_exceptions(exception_list, unit)
    for port in excepted - {port_base(name) for name in ports}:
        fail(unit, f"{exception_list} excepts {port}, which the unit does not have")

    # One path per endpoint: the start, then a row per cell output
    faults = {}
    timed = set()
    endpoint = None
    row = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+(\S+) (?:-> \S+ )?\((\S+)\) \S+$")
    for number, line in enumerate((run / "outputs.txt").read_text().splitlines(), 1):
        header = re.match(r"^Endpoint (\S+), slack -?[\d.]+$", line)
        if header:
            endpoint = header.group(1)
            timed.add(endpoint)
            cells = []
            continue
        if (not line.strip() or line.startswith(("Startpoint ", "Note:"))
                or re.match(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$", line)
                or re.match(r"^\s*-?[\d.]+\s+-?[\d.]+\s+input delay and latency$", line)
                or re.match(r"^\s*-?[\d.]+\s+(arrival at \S+ \(port\)|required|slack \((met|VIOLATED)\))$", line)):
            continue
        match = row.match(line)
        if not match or endpoint is None:
            fail(unit, f"outputs.txt:{number}: unparsed line '{line}'")
        pin, cell = match.groups()
        if cell == "port":
            if pin != endpoint:
                faults.setdefault(endpoint, f"fed from the input {pin}, not a register")
            continue
        cells.append(cell)
        if len(cells) > 1 and not re.match(r"^(BUF|INV|HB)", cell):
            faults.setdefault(endpoint, f"{cell} after the launching cell {cells[0]}")

    # Faults by port, with the first bit's reason. With one clock, only a constant output has
    # no timed path.
    checked = 0
    constant = 0
    failed = {}
    for port in ports:
        if port_base(port) in external or port_base(port) in excepted:
            continue
        checked += 1
        if port not in timed:
            constant += 1
        elif port in faults:
            failed.setdefault(port_base(port), []).append((port, faults[port]))
    for base, bits in failed.items():
        more = f" and {len(bits) - 1} more bits" if len(bits) > 1 else ""
        print(f"FAIL boundary {unit} {bits[0][0]}{more}: {bits[0][1]}")
    print(f"{unit}: {checked} output bits to other units, {constant} of them constant, "
          f"{sum(len(bits) for bits in failed.values())} with logic after the register, "
          f"{len(excepted)} ports excepted")
    if failed:
        sys.exit(1)


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--paths":
        paths(Path(sys.argv[2]), sys.argv[3])
        return
    if len(sys.argv) == 6 and sys.argv[1] == "--boundary":
        boundary(Path(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5])
        return
    if len(sys.argv) != 3:
        print("usage: synth_report.py RUN_DIR UNIT | --paths RUN_DIR UNIT | "
              "--boundary RUN_DIR UNIT TOP_RTL EXCEPTIONS", file=sys.stderr)
        sys.exit(2)
    run = Path(sys.argv[1])
    unit = sys.argv[2]

    texts = {}
    for name in ("results.txt", "cells.txt", "timing.txt", "synth.log", "netlist.v"):
        path = run / name
        if not path.is_file() or path.stat().st_size == 0:
            fail(unit, f"{path} is missing or empty")
        if name != "netlist.v":
            texts[name] = path.read_text()

    # Figures of the timed netlist
    figures = {}
    patterns = {
        "cells": r"^cells (\d+)$",
        "registers": r"^registers (\d+)$",
        "area": r"^area ([\d.]+)$",
        "slack": r"^worst slack (-?[\d.]+)$",
    }
    for key, pattern in patterns.items():
        match = re.search(pattern, texts["results.txt"], re.MULTILINE)
        if not match:
            fail(unit, f"no '{key}' line in results.txt")
        figures[key] = match.group(1)

    if not re.search(rf"^=== {re.escape(unit)} ===$", texts["cells.txt"], re.MULTILINE):
        fail(unit, "cells.txt has no section for the top")
    if not re.search(r"^Endpoint \S+, slack -?[\d.]+$", texts["timing.txt"], re.MULTILINE):
        fail(unit, "timing.txt holds no timed path")

    # Slack by the layout estimate, from the closing note of the run
    notes = [line for line in texts["synth.log"].splitlines() if "[FLOW-040]" in line]
    if len(notes) != 1:
        fail(unit, f"expected one FLOW-040 note in synth.log, found {len(notes)}")
    met = re.search(r"is met with (-?[\d.]+) ps to spare", notes[0])
    missed = re.search(r"is missed by (-?[\d.]+) ps", notes[0])
    if met:
        estimate = float(met.group(1))
    elif missed:
        estimate = -float(missed.group(1))
    else:
        fail(unit, f"unparsed note: {notes[0]}")

    # The layout estimate decides, as the netlist's own timing has unbuffered high-fanout nets
    # and no clock tree; it is printed beside it
    print(f"{unit} {figures['cells']} {figures['registers']} {figures['area']} "
          f"{estimate:.1f} {float(figures['slack']):.1f}")

    if estimate < 0:
        fail(unit, f"negative setup slack {estimate} ps by the layout estimate")


if __name__ == "__main__":
    main()
