#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : per-unit layout summary at both corners
# =============================================================================

import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
SECTIONS = ["counts", "routing", "constraints"] + [f"corner {corner}" for corner in CORNERS]
NUMBER = r"(-?\d+(?:\.\d+)?(?:e[+-]?\d+)?)"

# STA gives this slack when a corner has no path of a kind
NO_PATH = 1e29


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Parsing
# -----------------------------------------------------------------------------


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("## "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None and line.strip():
            sections[name].append(line)
    for section in SECTIONS:
        if section not in sections:
            raise ReportError(f"{path}: missing section {section}")
    return sections


def fields(path, sections, name):
    values = {}
    for line in sections[name]:
        match = re.match(rf"^(\w+)\s+{NUMBER}$", line.strip())
        if not match:
            raise ReportError(f"{path}: section {name}: unparsed line '{line}'")
        values[match.group(1)] = float(match.group(2))
    return values


def need(path, values, key, section):
    if key not in values:
        raise ReportError(f"{path}: section {section}: no {key} line")
    return values[key]


def constraint_problems(path, sections):
    lines = sections["constraints"]
    if not lines or lines[-1].strip() != "end":
        raise ReportError(f"{path}: section constraints: no end line")
    return [line.strip() for line in lines[:-1] if not line.startswith(" ")]


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def flow_usage(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    text = path.read_text()
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not (elapsed and memory):
        raise ReportError(f"{path}: unparsed time or memory line")
    if status and int(status.group(1)) != 0:
        raise ReportError(f"{path}: flow exit status {status.group(1)}")
    seconds = 0.0
    for part in elapsed.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(memory.group(1)) / 1024 / 1024


def read_run(folder):
    name = folder.name
    report = folder / "pnr.rpt"
    sections = read_sections(report)
    run = {"name": name}

    counts = fields(report, sections, "counts")
    run["cells"] = int(need(report, counts, "cells", "counts"))
    run["macros"] = int(need(report, counts, "macros", "counts"))

    routing = fields(report, sections, "routing")
    run["unrouted"] = int(need(report, routing, "unrouted", "routing"))
    run["nets"] = int(need(report, routing, "nets", "routing"))

    run["constraints"] = constraint_problems(report, sections)

    for corner in CORNERS:
        section = f"corner {corner}"
        values = fields(report, sections, section)
        for check in ["setup", "hold"]:
            slack = need(report, values, f"{check}_ws", section)
            if abs(slack) >= NO_PATH:
                raise ReportError(f"{report}: section {section}: no {check} path")
            run[f"{corner}_{check}"] = slack

    run["drc"] = drc_count(folder / "reports" / "asap7" / name / "base" / "5_route_drc.rpt")
    run["seconds"], run["memory"] = flow_usage(folder / "time.txt")
    return run


# -----------------------------------------------------------------------------
# Release rule
# -----------------------------------------------------------------------------


def misses(run):
    found = []
    if run["unrouted"]:
        found.append(f"{run['unrouted']} unrouted nets")
    if run["drc"]:
        found.append(f"{run['drc']} DRC violations")
    for corner in CORNERS:
        for check in ["setup", "hold"]:
            if run[f"{corner}_{check}"] < 0:
                found.append(f"{corner} {check} slack {run[f'{corner}_{check}']:.1f} ps")
    found += [f"constraint check: {problem}" for problem in run["constraints"]]
    return found


def duration(seconds):
    minutes = round(seconds / 60)
    return f"{minutes // 60}h{minutes % 60:02d}"


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py RUN_FOLDER...", file=sys.stderr)
        return 2

    # Every run is read, so that one missing report does not hide another.
    runs = []
    errors = []
    for folder in sys.argv[1:]:
        try:
            runs.append(read_run(Path(folder)))
        except ReportError as error:
            errors.append(str(error))

    header = ("Unit", "Cells", "Macros", "Time", "Peak GB", "Unrouted", "DRC",
              "WC setup", "WC hold", "BC setup", "BC hold")
    print("{:<14} {:>7} {:>6} {:>5} {:>7} {:>8} {:>5} {:>8} {:>8} {:>8} {:>8}".format(*header))
    for run in runs:
        print("{:<14} {:>7} {:>6} {:>5} {:>7.1f} {:>8} {:>5} {:>8.1f} {:>8.1f} {:>8.1f} {:>8.1f}".format(
            run["name"], run["cells"], run["macros"], duration(run["seconds"]), run["memory"],
            run["unrouted"], run["drc"], run["WC_setup"], run["WC_hold"], run["BC_setup"],
            run["BC_hold"]))

    failed = bool(errors)
    for error in errors:
        print(f"pnr_report: {error}", file=sys.stderr)
    for run in runs:
        for miss in misses(run):
            print(f"{run['name']}: not met: {miss}", file=sys.stderr)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
