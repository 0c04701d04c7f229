#!/usr/bin/env python3
"""Check one synthesis run's reports and print its figures as a table row."""

import re
import sys
from pathlib import Path


def fail(unit, reason):
    print(f"{unit}: synthesis check failed: {reason}", file=sys.stderr)
    sys.exit(1)


def main():
    if len(sys.argv) != 3:
        print("usage: synth_report.py RUN_DIR UNIT", file=sys.stderr)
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
