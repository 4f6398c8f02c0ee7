#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : per-unit layout summary at both corners
# =============================================================================

import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
SECTIONS = ["counts", "routing", "constraints"] + [
    f"{kind} {corner}" for kind in ("corner", "resets", "crossings", "irq") for corner in CORNERS]
NUMBER = r"(-?\d+(?:\.\d+)?(?:e[+-]?\d+)?)"
SLACK = rf"(none|{NUMBER})"
RESET_PORTS = ["rst_n", "presetn", "stages"]
CROSSINGS = ["clk_to_pclk", "pclk_to_clk"]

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


def resets(path, sections, corner):
    section = f"resets {corner}"
    found = {}
    for line in sections[section]:
        absent = re.match(r"^(\w+)\s+absent\s*$", line)
        match = re.match(rf"^(\w+)\s+endpoints\s+(\d+)\s+recovery\s+{SLACK}\s+removal\s+{SLACK}\s*$",
                         line)
        if absent:
            found[absent.group(1)] = None
        elif match:
            port, endpoints, recovery, removal = match.group(1, 2, 3, 5)
            if int(endpoints) == 0:
                found[port] = (0, None, None)
                continue
            if "none" in (recovery, removal):
                raise ReportError(f"{path}: section {section}: {port} has endpoints but no path")
            found[port] = (int(endpoints), float(recovery), float(removal))
        else:
            raise ReportError(f"{path}: section {section}: unparsed line '{line}'")
    for port in RESET_PORTS:
        if port not in found:
            raise ReportError(f"{path}: section {section}: no {port} line")
    return found


def crossings(path, sections, corner):
    section = f"crossings {corner}"
    lines = sections[section]
    if len(lines) == 1 and re.match(r"^pclk\s+absent\s*$", lines[0]):
        return None
    found = {}
    for line in lines:
        match = re.match(rf"^(\w+)\s+{SLACK}(?:\s+(\S+))?\s*$", line.strip())
        if not match:
            raise ReportError(f"{path}: section {section}: unparsed line '{line}'")
        name, slack, end = match.group(1, 2, 4)
        if slack == "none" or not end:
            raise ReportError(f"{path}: section {section}: {name} has no path")
        found[name] = float(slack)
    for name in CROSSINGS:
        if name not in found:
            raise ReportError(f"{path}: section {section}: no {name} line")
    return found


def irq(path, sections, corner):
    section = f"irq {corner}"
    lines = sections[section]
    if len(lines) == 1 and re.match(r"^irq\s+absent\s*$", lines[0]):
        return None
    if len(lines) != 1:
        raise ReportError(f"{path}: section {section}: expected one line")
    match = re.match(rf"^irq\s+clock\s+(\w+)\s+setup\s+{SLACK}\s+hold\s+{SLACK}\s*$", lines[0])
    if not match:
        raise ReportError(f"{path}: section {section}: unparsed line '{lines[0]}'")
    clock, setup, hold = match.group(1, 2, 4)
    if "none" in (setup, hold):
        raise ReportError(f"{path}: section {section}: no path")
    return clock, float(setup), float(hold)


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


# total overflow of the last congestion report of the global router
def overflow(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing log")
    totals = re.findall(r"^Total\s+\d+\s+\d+\s+[\d.]+%\s+\d+\s*/\s*\d+\s*/\s*(\d+)\s*$",
                        path.read_text(), re.MULTILINE)
    if not totals:
        raise ReportError(f"{path}: no congestion report")
    return int(totals[-1])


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


def read_run(folder, grt=False):
    name = folder.name
    report = folder / ("pnr_grt.rpt" if grt else "pnr.rpt")
    sections = read_sections(report)
    run = {"name": name}

    counts = fields(report, sections, "counts")
    run["cells"] = int(need(report, counts, "cells", "counts"))
    run["macros"] = int(need(report, counts, "macros", "counts"))

    routing = fields(report, sections, "routing")
    run["unrouted"] = int(need(report, routing, "unrouted", "routing"))
    run["nets"] = int(need(report, routing, "nets", "routing"))
    if grt:
        # No net has a wire before detailed routing.
        run["unrouted"] = None

    run["constraints"] = constraint_problems(report, sections)

    for corner in CORNERS:
        section = f"corner {corner}"
        values = fields(report, sections, section)
        for check in ["setup", "hold"]:
            slack = need(report, values, f"{check}_ws", section)
            if abs(slack) >= NO_PATH:
                raise ReportError(f"{report}: section {section}: no {check} path")
            run[f"{corner}_{check}"] = slack
        run[f"{corner}_resets"] = resets(report, sections, corner)
        run[f"{corner}_crossings"] = crossings(report, sections, corner)
        run[f"{corner}_irq"] = irq(report, sections, corner)

    if grt:
        run["drc"] = None
        run["overflow"] = overflow(folder / "logs" / "asap7" / name / "base" / "5_1_grt.log")
    else:
        run["drc"] = drc_count(folder / "reports" / "asap7" / name / "base" / "5_route_drc.rpt")
    run["seconds"], run["memory"] = flow_usage(folder / "time.txt")
    return run


# -----------------------------------------------------------------------------
# Release rule
# -----------------------------------------------------------------------------


# The registered probe releases its leaves through the stages, rst_n clearing
# the root alone, and the port probe from rst_n with no stage.
def distribution_misses(run, corner):
    resets = run[f"{corner}_resets"]
    core = resets.get("rst_n")
    stages = resets.get("stages")
    core_pins = core[0] if core else 0
    stage_pins = stages[0] if stages else 0
    if run["name"] == "reset_probe" and (core_pins != 1 or stage_pins == 0):
        return [f"{corner} rst_n reaches {core_pins} pins and the stages {stage_pins}"]
    if run["name"] != "reset_probe" and stage_pins:
        return [f"{corner} {stage_pins} reset pins behind a flop"]
    return []


def misses(run):
    found = []
    if run["unrouted"]:
        found.append(f"{run['unrouted']} unrouted nets")
    if run["drc"]:
        found.append(f"{run['drc']} DRC violations")
    if run.get("overflow"):
        found.append(f"global routing overflow {run['overflow']}")
    for corner in CORNERS:
        for check in ["setup", "hold"]:
            if run[f"{corner}_{check}"] < 0:
                found.append(f"{corner} {check} slack {run[f'{corner}_{check}']:.1f} ps")
        for port, figures in run[f"{corner}_resets"].items():
            if figures is None or figures[0] == 0:
                continue
            for check, slack in zip(("recovery", "removal"), figures[1:]):
                if slack < 0:
                    found.append(f"{corner} {port} {check} slack {slack:.1f} ps")
        for name, slack in (run[f"{corner}_crossings"] or {}).items():
            if slack < 0:
                found.append(f"{corner} {name} crossing slack {slack:.1f} ps")
        found += distribution_misses(run, corner)
        if run[f"{corner}_irq"] is not None:
            clock, setup, hold = run[f"{corner}_irq"]
            if clock != "pclk":
                found.append(f"{corner} irq timed against {clock}, not pclk")
            for check, slack in (("setup", setup), ("hold", hold)):
                if slack < 0:
                    found.append(f"{corner} irq {check} slack {slack:.1f} ps")
    found += [f"constraint check: {problem}" for problem in run["constraints"]]
    return found


def figure(value):
    return "-" if value is None else f"{value:.1f}"


def print_checks(run):
    for corner in CORNERS:
        for port, figures in run[f"{corner}_resets"].items():
            if figures is None:
                print(f"  {corner} {port:<8} absent")
            else:
                endpoints, recovery, removal = figures
                print(f"  {corner} {port:<8} {endpoints:6d} endpoints  recovery {figure(recovery):>8}"
                      f"  removal {figure(removal):>8}")
        for name, slack in (run[f"{corner}_crossings"] or {}).items():
            print(f"  {corner} {name:<12} {slack:8.1f}")
        if run[f"{corner}_crossings"] is None:
            print(f"  {corner} crossings    none (no pclk)")
        if run[f"{corner}_irq"] is None:
            print(f"  {corner} irq          absent")
        else:
            clock, setup, hold = run[f"{corner}_irq"]
            print(f"  {corner} irq          {clock}  setup {setup:8.1f}  hold {hold:8.1f}")


def duration(seconds):
    minutes = round(seconds / 60)
    return f"{minutes // 60}h{minutes % 60:02d}"


def print_grt_table(runs):
    header = ("Unit", "Cells", "Macros", "Time", "Peak GB", "Overflow",
              "WC setup", "WC hold", "BC setup", "BC hold")
    print("{:<16} {:>7} {:>6} {:>5} {:>7} {:>8} {:>8} {:>8} {:>8} {:>8}".format(*header))
    for run in runs:
        print("{:<16} {:>7} {:>6} {:>5} {:>7.1f} {:>8} {:>8.1f} {:>8.1f} {:>8.1f} {:>8.1f}".format(
            run["name"], run["cells"], run["macros"], duration(run["seconds"]), run["memory"],
            run["overflow"], run["WC_setup"], run["WC_hold"], run["BC_setup"], run["BC_hold"]))
    print("Global routing only: no detailed routing, so no unrouted or DRC figures. "
          "Slacks use parasitics estimated from the global routes.")


def main():
    arguments = sys.argv[1:]
    grt = bool(arguments) and arguments[0] == "--grt"
    if grt:
        arguments = arguments[1:]
    if not arguments:
        print("usage: pnr_report.py [--grt] RUN_FOLDER...", file=sys.stderr)
        return 2

    # Every run is read, so that one missing report does not hide another.
    runs = []
    errors = []
    for folder in arguments:
        try:
            runs.append(read_run(Path(folder), grt))
        except ReportError as error:
            errors.append(str(error))

    if grt:
        print_grt_table(runs)
    else:
        header = ("Unit", "Cells", "Macros", "Time", "Peak GB", "Unrouted", "DRC",
                  "WC setup", "WC hold", "BC setup", "BC hold")
        print("{:<14} {:>7} {:>6} {:>5} {:>7} {:>8} {:>5} {:>8} {:>8} {:>8} {:>8}".format(*header))
        for run in runs:
            print("{:<14} {:>7} {:>6} {:>5} {:>7.1f} {:>8} {:>5} {:>8.1f} {:>8.1f} {:>8.1f} {:>8.1f}".format(
                run["name"], run["cells"], run["macros"], duration(run["seconds"]), run["memory"],
                run["unrouted"], run["drc"], run["WC_setup"], run["WC_hold"], run["BC_setup"],
                run["BC_hold"]))
    for run in runs:
        print(run["name"])
        print_checks(run)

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
