#!/usr/bin/env python3
"""Table of the layout jobs of one make pnr run, and the modules of the design they leave out."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK = ("i_clk", 2500.0)
# Counts in lcw_signoff.txt, each required
COUNTS = ("nets", "unrouted", "drc", "drc_final", "wiring", "clock_ports", "clock_ports_missing",
          "no_input_delay", "no_output_delay", "unconstrained_endpoints", "no_clock", "loops")
# Larger slacks than this are the timer's stand-in for no timed path, in ps
SLACK_LIMIT = 1e6
COLUMNS = ("job", "cells", "setup_wc", "hold_wc", "setup_bc", "hold_bc", "unrouted", "drc",
           "equiv", "stage", "seconds", "peak_mb", "result")


def build_name(job):
    return job.replace(":", "_").replace("=", "_")


def job_parts(job):
    """Module and parameters of a job written as MODULE:NAME=VALUE:.."""
    words = job.split(":")
    return words[0], dict(word.split("=", 1) for word in words[1:])


def read_plan(path):
    jobs = []
    total = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 3 and words[0] == "job":
            if any(words[1] == job or words[2] == folder for job, folder in jobs):
                raise ValueError(f"{path}:{number}: second line for job {words[1]} or folder {words[2]}")
            jobs.append((words[1], words[2]))
        elif len(words) == 2 and words[0] == "total_seconds" and words[1].isdigit() and total is None:
            total = int(words[1])
        else:
            raise ValueError(f"{path}:{number}: unparsed line '{line}'")
    return jobs, total


def read_status(path):
    status = {}
    patterns = {
        "job": r"\S+",
        "cells": r"\d+",
        "synthesis": r"pass|fail",
        "timeout": r"\d+",
        "layout": r"pass|fail|timeout",
        "equivalence": r"pass|fail",
    }
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in patterns or not re.fullmatch(patterns[words[0]], words[1]):
            raise ValueError(f"{path}:{number}: unparsed line '{line}'")
        if words[0] in status:
            raise ValueError(f"{path}:{number}: second {words[0]} line")
        status[words[0]] = words[1]
    return status


def read_time(path):
    """Wall time in seconds and peak memory in MB from the record of /usr/bin/time -v."""
    text = path.read_text()
    wall = re.search(r"^\s*Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)$", text, re.MULTILINE)
    peak = re.search(r"^\s*Maximum resident set size \(kbytes\): (\d+)$", text, re.MULTILINE)
    if not wall or not peak:
        raise ValueError(f"{path}: no wall time or peak memory")
    seconds = 0.0
    for field in wall.group(1).split(":"):
        seconds = seconds * 60 + float(field)
    return round(seconds), round(int(peak.group(1)) / 1024)


def last_stage(logs):
    """The last stage of the flow whose log is complete, and the one still open, if any."""
    def key(path):
        stage, step = re.match(r"^(\d+)_([^_.]+)", path.name).groups()
        return int(stage), int(step) if step.isdigit() else 99
    done = sorted((path for path in logs.glob("[0-9]_*.log") if not path.name.endswith(".tmp.log")), key=key)
    open_logs = sorted(logs.glob("[0-9]_*.tmp.log"), key=key)
    reached = done[-1].name[:-len(".log")] if done else "-"
    if open_logs:
        reached += "(in " + open_logs[-1].name[:-len(".tmp.log")] + ")"
    return reached


def read_signoff(path):
    """Figures of lcw_signoff.txt. A slack of none means no timed path, and the clocks are a list
    of (name, period)."""
    figures = {"clocks": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 2 and words[0] in COUNTS and words[1].isdigit():
            key, value = words[0], int(words[1])
        elif (len(words) == 3 and words[0] in ("setup", "hold") and words[1] in CORNERS
              and (words[2] == "none" or re.fullmatch(r"-?\d+(\.\d+)?", words[2]))):
            key = f"{words[0]}_{words[1].lower()}"
            value = None if words[2] == "none" else float(words[2])
        elif len(words) == 3 and words[0] == "clock" and re.fullmatch(r"\d+(\.\d+)?", words[2]):
            figures["clocks"].append((words[1], float(words[2])))
            continue
        elif words == ["clock", "none"]:
            key, value = "clock_none", True
        elif len(words) == 2 and words[0] in ("placement", "result") and words[1] in ("pass", "fail"):
            key, value = words[0], words[1]
        else:
            raise ValueError(f"{path}:{number}: unparsed line '{line}'")
        if key in figures:
            raise ValueError(f"{path}:{number}: second {key} line")
        figures[key] = value
    if "clock_none" in figures and figures["clocks"]:
        raise ValueError(f"{path}: clock none beside a clock line")
    return figures


def check_job(run, job, folder):
    """Returns the table row and the list of reasons the job fails."""
    row = dict.fromkeys(COLUMNS, "-")
    row["job"] = job
    faults = []
    base = run / folder
    module = job_parts(job)[0]

    status_path = base / "status.txt"
    if not status_path.is_file():
        return row, ["no status file, the job did not run"]
    logs = base / "flow" / "logs" / "asap7" / module / "base"
    row["stage"] = last_stage(logs)
    try:
        row["seconds"], row["peak_mb"] = read_time(base / "time.txt")
    except (OSError, ValueError) as error:
        faults.append(f"no time record ({error})")
    try:
        status = read_status(status_path)
    except ValueError as error:
        return row, faults + [str(error)]
    if status.get("job") != job:
        return row, faults + [f"status file of job {status.get('job', '-')}"]
    row["cells"] = status.get("cells", "-")
    if status.get("synthesis") != "pass":
        return row, faults + ["synthesis failed"]
    if status.get("layout") == "timeout":
        return row, faults + [f"layout stopped at the time-out of {status.get('timeout', '?')} s"]
    if status.get("layout") != "pass":
        return row, faults + ["layout failed"]

    if not (logs / "6_report.log").is_file() or any(logs.glob("[0-9]_*.tmp.log")):
        faults.append(f"the flow's logs end at {row['stage']}, not at its final report")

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
        if signoff[key] is None or abs(signoff[key]) >= SLACK_LIMIT:
            faults.append(f"no timed path for {key}")
            continue
        row[key] = f"{signoff[key]:.1f}"
        if signoff[key] < 0:
            faults.append(f"negative {key} slack")
    for key in COUNTS + ("placement", "result"):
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
    if signoff.get("drc_final", 0) != 0:
        faults.append("DRC violations in the final layout")
    if signoff.get("wiring", 0) != 0:
        faults.append("opens or other wiring faults")
    if signoff.get("placement", "pass") != "pass":
        faults.append("overlapping or misplaced cells")
    if signoff["clocks"] != [CLOCK]:
        found = ", ".join(f"{name} {period:g} ps" for name, period in signoff["clocks"]) or "none"
        faults.append(f"clocks are {found}, not {CLOCK[0]} at {CLOCK[1]:g} ps")
    if signoff.get("clock_ports", 0) == 0:
        faults.append("no port carries the clock")
    if signoff.get("clock_ports_missing", 0) != 0:
        faults.append("clock ports without the clock")
    for key, fault in (("no_input_delay", "inputs without an input delay"),
                       ("no_output_delay", "outputs without an output delay"),
                       ("unconstrained_endpoints", "unconstrained endpoints"),
                       ("no_clock", "registers without a clock"),
                       ("loops", "combinational loops")):
        if signoff.get(key, 0) != 0:
            faults.append(f"{signoff[key]} {fault}")
    if signoff.get("result") != "pass" and not faults:
        faults.append("layout checks failed")
    return row, faults


def list_files(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("#", "//")):
            continue
        if line.startswith("-f "):
            files += list_files(line[3:].strip())
        else:
            files.append(Path(line))
    return files


def skip_parens(text, start):
    """Index just past the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError("unbalanced parentheses")


def evaluate(expression, constants):
    """Integer value of a constant expression of package parameters, or None."""
    text = expression.replace("$clog2", "clog2")
    if not re.fullmatch(r"[\w\s+\-*/%()<>]*", text):
        return None
    if any(name not in constants and name != "clog2" and not name.isdigit()
           for name in re.findall(r"\b\w+\b", text)):
        return None
    try:
        return int(eval(text.replace("/", "//"), {"__builtins__": {}, "clog2": lambda value: (value - 1).bit_length()},
                        constants))
    except (ArithmeticError, SyntaxError, TypeError, ValueError):
        return None


def read_constants(texts):
    """Values of the packages' integer parameters that can be worked out from each other."""
    pending = {}
    for text in texts:
        for package in re.finditer(r"\bpackage\s+\w+\s*;(.*?)\bendpackage\b", text, re.DOTALL):
            for match in re.finditer(r"\b(?:localparam|parameter)\b[^=;]*?\b(\w+)\s*=\s*([^;]+);", package.group(1)):
                pending[match.group(1)] = match.group(2)
    constants = {}
    while True:
        solved = {name: evaluate(value, constants) for name, value in pending.items()}
        solved = {name: value for name, value in solved.items() if value is not None}
        if not solved:
            return constants
        constants.update(solved)
        pending = {name: value for name, value in pending.items() if name not in solved}


def read_design(list_path):
    """Module name to its list of instances (instance name, module, parameter overrides), with
    each override worked out to a number where the packages allow."""
    bodies = {}
    texts = []
    for path in list_files(list_path):
        if path.suffix not in (".sv", ".v"):
            continue
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.DOTALL)
        texts.append(text)
        for match in re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", text, re.DOTALL):
            bodies[match.group(1)] = match.group(2)
    constants = read_constants(texts)
    design = {}
    pattern = re.compile(r"\b(" + "|".join(map(re.escape, bodies)) + r")\s*(#\s*\(|\w+\s*(?:\[[^\]]*\]\s*)?\()")
    for name, body in bodies.items():
        instances = []
        for match in pattern.finditer(body):
            overrides = {}
            rest = match.end(1)
            if match.group(2).startswith("#"):
                open_at = body.index("(", rest)
                close_at = skip_parens(body, open_at)
                for setting in re.finditer(r"\.(\w+)\s*\(([^()]*)\)", body[open_at + 1:close_at - 1]):
                    value = evaluate(setting.group(2), constants)
                    overrides[setting.group(1)] = str(value) if value is not None else setting.group(2).strip()
                rest = close_at
            instance = re.match(r"\s*(\w+)", body[rest:])
            instances.append((instance.group(1), match.group(1), overrides))
        design[name] = instances
    return design


def uncovered(design, module, overrides, path, jobs):
    """Instances under path that no job covers, and whether nothing below path is covered.
    A job covers its module and everything below it."""
    if any(job_module == module and job_parameters == overrides for job_module, job_parameters in jobs):
        return [], False
    children = [uncovered(design, child, child_overrides, f"{path}.{instance}", jobs)
                for instance, child, child_overrides in design.get(module, [])]
    if all(whole for _, whole in children):
        below = " and everything below it" if children else ""
        return [f"{path} ({module}){below}"], True
    missing = [f"{path} ({module}), its own logic"]
    for child_missing, _ in children:
        missing += child_missing
    return missing, False


def block_passed(run, block, sources):
    """True when the whole-block job passed on the RTL as it stands now."""
    base = run / build_name(block)
    try:
        row, faults = check_job(run, block, build_name(block))
        newest = max(source.stat().st_mtime for source in sources)
        return not faults and (base / "status.txt").stat().st_mtime > newest
    except (OSError, ValueError):
        return False


def print_table(rows):
    widths = {key: max(len(key), *(len(str(row[key])) for row in rows)) for key in COLUMNS}
    print("  ".join(key.ljust(widths[key]) for key in COLUMNS))
    for row in rows:
        print("  ".join(str(row[key]).ljust(widths[key]) for key in COLUMNS))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--job", help="report this one job of PNR_DIR alone")
    parser.add_argument("--no-coverage", action="store_true", help="skip the check that the jobs cover the design")
    parser.add_argument("pnr_dir", type=Path)
    parser.add_argument("rtl_list", nargs="?")
    parser.add_argument("top", nargs="?")
    parser.add_argument("block", nargs="?")
    args = parser.parse_args()
    run = args.pnr_dir

    if args.job:
        row, faults = check_job(run, args.job, build_name(args.job))
        row["result"] = "fail" if faults else "pass"
        print_table([row])
        for fault in faults:
            print(f"FAIL pnr {args.job}: {fault}")
        sys.exit(1 if faults else 0)
    if not (args.rtl_list and args.top and args.block):
        parser.error("RTL_LIST, TOP and BLOCK are needed without --job")

    plan_path = run / "plan.txt"
    if not plan_path.is_file():
        print(f"FAIL pnr: {plan_path} is missing")
        sys.exit(1)
    try:
        jobs, total = read_plan(plan_path)
    except ValueError as error:
        print(f"FAIL pnr: {error}")
        sys.exit(1)
    if not jobs:
        print("FAIL pnr: the plan holds no job")
        sys.exit(1)

    rows = []
    failures = []
    for job, folder in jobs:
        row, faults = check_job(run, job, folder)
        row["result"] = "fail" if faults else "pass"
        rows.append(row)
        failures += [f"{job}: {fault}" for fault in faults]
    print_table(rows)
    if total is None:
        failures.append("no total run time")
    else:
        print(f"total run time {total} s")

    # Modules of the design that no job covers. The top holds only wiring between the units,
    # which the whole-block job alone lays out.
    if not args.no_coverage:
        try:
            design = read_design(args.rtl_list)
        except (OSError, ValueError, AttributeError) as error:
            print(f"FAIL pnr: the design's module tree could not be read ({error})")
            sys.exit(1)
        if args.top not in design:
            print(f"FAIL pnr: {args.top} is not in {args.rtl_list}")
            sys.exit(1)
        covering = [job_parts(job) for job, _ in jobs]
        sources = list_files(args.rtl_list)
        if block_passed(run, args.block, sources):
            print(f"{args.top}: the wiring between the units is laid out by the whole-block job")
        else:
            print(f"NOT LAID OUT {args.top}: the wiring between the units (make pnr-block has not passed "
                  "on this RTL)")
        missing = []
        for instance, module, overrides in design[args.top]:
            missing += uncovered(design, module, overrides, f"{args.top}.{instance}", covering)[0]
        failures += [f"{item}: no job covers it" for item in dict.fromkeys(missing)]

    for failure in failures:
        print(f"FAIL pnr {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
