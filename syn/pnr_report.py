#!/usr/bin/env python3
"""Table of the layout jobs of one make pnr run."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
COLUMNS = ("module", "taken", "cells", "setup_wc", "hold_wc", "setup_bc", "hold_bc", "unrouted",
           "drc", "equiv", "seconds", "result")


def read_plan(path):
    jobs = []
    unsplit = []
    total = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) >= 4 and words[0] == "job":
            jobs.append((words[1], words[2], ",".join(words[3:])))
        elif len(words) == 2 and words[0] == "unsplit":
            unsplit.append(words[1])
        elif len(words) == 2 and words[0] == "total_seconds" and words[1].isdigit():
            total = int(words[1])
        else:
            raise ValueError(f"{path}:{number}: unparsed line '{line}'")
    return jobs, unsplit, total


def read_status(path):
    status = {}
    patterns = {
        "job": r"\S+",
        "cells": r"\d+",
        "synthesis": r"pass|fail",
        "layout": r"pass|fail",
        "equivalence": r"pass|fail",
        "seconds": r"\d+",
    }
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in patterns or not re.fullmatch(patterns[words[0]], words[1]):
            raise ValueError(f"{path}:{number}: unparsed line '{line}'")
        status[words[0]] = words[1]
    return status


def read_signoff(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 2 and words[0] in ("nets", "unrouted", "drc") and words[1].isdigit():
            figures[words[0]] = int(words[1])
        elif (len(words) == 3 and words[0] in ("setup", "hold") and words[1] in CORNERS
              and re.fullmatch(r"-?\d+(\.\d+)?", words[2])):
            figures[f"{words[0]}_{words[1].lower()}"] = float(words[2])
        elif len(words) == 2 and words[0] == "result" and words[1] in ("pass", "fail"):
            figures["result"] = words[1]
        else:
            raise ValueError(f"{path}:{number}: unparsed line '{line}'")
    return figures


def check_job(run, job, folder, taken, limit):
    """Returns the table row and the list of reasons the job fails."""
    row = dict.fromkeys(COLUMNS, "-")
    row["module"] = job
    row["taken"] = taken
    faults = []
    base = run / folder

    status_path = base / "status.txt"
    if not status_path.is_file():
        return row, ["no status file, the job did not run"]
    try:
        status = read_status(status_path)
    except ValueError as error:
        return row, [str(error)]
    row["seconds"] = status.get("seconds", "-")
    row["cells"] = status.get("cells", "-")
    if status.get("synthesis") != "pass":
        return row, ["synthesis failed"]
    if int(status["cells"]) > limit:
        return row, [f"{status['cells']} cells, over the limit of {limit}"]
    if status.get("layout") != "pass":
        return row, ["layout failed"]

    row["equiv"] = status.get("equivalence", "-")
    if row["equiv"] != "pass":
        faults.append("equivalence not proved")

    signoff_path = base / "lcw_signoff.txt"
    if not signoff_path.is_file():
        return row, faults + ["no layout checks"]
    if not (base / "5_route_drc.rpt").is_file():
        faults.append("no router DRC report")
    try:
        signoff = read_signoff(signoff_path)
    except ValueError as error:
        return row, faults + [str(error)]

    for key in ("setup_wc", "hold_wc", "setup_bc", "hold_bc"):
        if key not in signoff:
            faults.append(f"no {key} figure")
            continue
        row[key] = f"{signoff[key]:.1f}"
        if signoff[key] < 0:
            faults.append(f"negative {key} slack")
    for key in ("nets", "unrouted", "drc", "result"):
        if key not in signoff:
            faults.append(f"no {key} line")
    row["unrouted"] = signoff.get("unrouted", "-")
    row["drc"] = signoff.get("drc", "-")
    if signoff.get("nets", 0) == 0:
        faults.append("no routed nets counted")
    if signoff.get("unrouted", 0) != 0:
        faults.append("unrouted nets")
    if signoff.get("drc", 0) != 0:
        faults.append("router DRC violations")
    if signoff.get("result") != "pass" and not faults:
        faults.append("layout checks failed")
    return row, faults


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py PNR_DIR CELL_LIMIT", file=sys.stderr)
        sys.exit(2)
    run = Path(sys.argv[1])
    limit = int(sys.argv[2])

    plan_path = run / "plan.txt"
    if not plan_path.is_file():
        print(f"FAIL pnr: {plan_path} is missing", file=sys.stderr)
        sys.exit(1)
    try:
        jobs, unsplit, total = read_plan(plan_path)
    except ValueError as error:
        print(f"FAIL pnr: {error}", file=sys.stderr)
        sys.exit(1)

    rows = []
    failures = []
    for job, folder, taken in jobs:
        row, faults = check_job(run, job, folder, taken, limit)
        row["result"] = "fail" if faults else "pass"
        rows.append(row)
        failures += [f"{job}: {fault}" for fault in faults]

    # Split units whose own logic has no layout at any size
    for unit in unsplit:
        row = dict.fromkeys(COLUMNS, "-")
        row.update(module=unit, taken="not_laid_out", result="fail")
        rows.append(row)
        failures.append(f"{unit}: own logic not laid out, no reduced size")

    widths = {key: max(len(key), *(len(str(row[key])) for row in rows)) for key in COLUMNS}
    print("  ".join(key.ljust(widths[key]) for key in COLUMNS))
    for row in rows:
        print("  ".join(str(row[key]).ljust(widths[key]) for key in COLUMNS))
    if total is None:
        failures.append("no total run time")
    else:
        print(f"total run time {total} s")

    for failure in failures:
        print(f"FAIL pnr {failure}")
    if not jobs:
        print("FAIL pnr: the plan holds no job")
        sys.exit(1)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
