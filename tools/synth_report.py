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


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--paths":
        paths(Path(sys.argv[2]), sys.argv[3])
        return
    if len(sys.argv) != 3:
        print("usage: synth_report.py RUN_DIR UNIT | --paths RUN_DIR UNIT", file=sys.stderr)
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
