#!/usr/bin/env python3
# =============================================================================
# synth_report.py : per-build synthesis and timing summary
# =============================================================================

import re
import sys
from pathlib import Path

COMMON_SECTIONS = ["counts", "summary", "worst paths", "worst path", "worst path list", "resets",
                   "crossings", "irq"]
RESET_PORTS = ["rst_n", "presetn", "stages"]
CROSSINGS = ["clk_to_pclk", "pclk_to_clk"]

# a stage drives at least this many loads to count as high fanout
HIGH_FANOUT = 32

NAMED_PATHS = {
    "slice": ["grant_half"],
    "unit": [],
    "iq64": [
        "engine_b_to_grant_word",
        "nonempty_to_sampling",
        "commit_to_bank_read",
        "commit_to_bitmap",
        "commit_to_deficit",
    ],
}
NAMED_PATHS["cioq2"] = NAMED_PATHS["iq64"] + ["commit_to_credit"]

NUMBER = r"(-?\d+(?:\.\d+)?)"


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
        elif name is not None:
            sections[name].append(line)
    return sections


def field(lines, key, section):
    for line in lines:
        match = re.match(rf"^{key}\s+{NUMBER}\s*$", line)
        if match:
            return float(match.group(1))
    raise ReportError(f"section {section}: no {key} line")


def parse_path(lines, section, through=None):
    text = "\n".join(lines)
    if "no cells" in text or "No paths found" in text:
        raise ReportError(f"section {section}: no path")
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    arrival = re.search(rf"{NUMBER}\s+data arrival time", text)
    slack = re.search(rf"{NUMBER}\s+slack \((MET|VIOLATED)\)", text)
    if not (start and end and arrival and slack):
        raise ReportError(f"section {section}: unparsed path")
    path = {
        "start": start.group(1),
        "end": end.group(1),
        "arrival": float(arrival.group(1)),
        "slack": float(slack.group(1)),
    }
    if through is not None:
        path["through"] = through_arrival(lines, through, section)
    return path


# arrival at the driver of the first net whose name matches
def through_arrival(lines, pattern, section):
    last_time = None
    for line in lines:
        if "(net)" in line:
            if re.search(pattern, line) and last_time is not None:
                return last_time
            continue
        match = re.match(rf"^\s*(?:\d+\s+)?{NUMBER}\s+{NUMBER}\s+[v^]\s", line)
        if match:
            last_time = float(match.group(2))
    raise ReportError(f"section {section}: no net matching {pattern}")


# -----------------------------------------------------------------------------
# Path structure
# -----------------------------------------------------------------------------

STAGE = re.compile(rf"^\s*(\d+)\s+{NUMBER}\s+{NUMBER}\s+[v^]\s+(\S+)\s+\((\S+)\)\s*$")
END_PIN = re.compile(rf"^\s*{NUMBER}\s+{NUMBER}\s+[v^]\s+(\S+)\s+\((\S+)\)\s*$")


# kept module of a pin, the part of its instance name before the last "/"
def module_of(pin):
    instance = pin.rsplit("/", 1)[0]
    return instance.rsplit("/", 1)[0] if "/" in instance else ""


def split_paths(lines):
    paths = []
    for line in lines:
        if line.startswith("Startpoint:"):
            paths.append([])
        if paths:
            paths[-1].append(line)
    return paths


# stages of one full path report, up to the data arrival line
def path_stages(lines, section):
    stages = []
    end_pin = None
    for line in lines:
        if "data arrival time" in line:
            break
        match = STAGE.match(line)
        if match:
            fanout, delay, _, pin, cell = match.groups()
            stages.append({
                "fanout": int(fanout),
                "delay": float(delay),
                "pin": pin,
                "cell": cell,
                "module": module_of(pin),
            })
            continue
        match = END_PIN.match(line)
        if match and not match.group(3).endswith("/CLK"):
            end_pin = (match.group(3), match.group(4))
    if end_pin is None:
        raise ReportError(f"section {section}: no endpoint pin")
    return stages, end_pin


def analyse_path(lines, section):
    path = parse_path(lines, section)
    stages, (end_pin, end_cell) = path_stages(lines, section)
    cells = [stage for stage in stages if stage["cell"] not in ("in", "out")]
    # the first cell stage of a flop start is its clock to output delay
    launch = 1 if cells and cells[0]["pin"].rsplit("/", 1)[0] == path["start"] else 0
    logic = cells[launch:]
    modules = [stage["module"] for stage in cells] + [module_of(end_pin)]
    crossings = sum(1 for before, after in zip(modules, modules[1:]) if before != after)
    widest = max(stages, key=lambda stage: stage["fanout"]) if stages else None
    slowest = max(stages, key=lambda stage: stage["delay"]) if stages else None
    high = sum(stage["delay"] for stage in stages if stage["fanout"] >= HIGH_FANOUT)
    # abc buffers a wide net inside one module as a chain of buffers
    buffers = [stage for stage in logic if stage["cell"].startswith("BUF")]
    path.update({
        "levels": len(logic),
        "crossings": crossings,
        "widest": widest,
        "slowest": slowest,
        "high_fanout_delay": high,
        "buffers": len(buffers),
        "buffer_delay": sum(stage["delay"] for stage in buffers),
        "end_cell": end_cell,
    })
    return path


def print_analysis(title, path):
    print(f"  {title}")
    print(f"    {path['start']} -> {path['end']} ({path['end_cell']})")
    print(f"    slack {path['slack']:6.0f}  arrival {path['arrival']:6.0f}  "
          f"levels {path['levels']:3d}  kept-module crossings {path['crossings']:2d}  "
          f"delay in stages of fanout >= {HIGH_FANOUT} {path['high_fanout_delay']:6.0f}")
    print(f"    buffers {path['buffers']:3d} with delay {path['buffer_delay']:6.0f}")
    for label in ("widest", "slowest"):
        stage = path[label]
        if stage is not None:
            print(f"    {label:8s} {stage['cell']:26s} fanout {stage['fanout']:5d}  "
                  f"delay {stage['delay']:6.0f}  {stage['pin']}")


def print_paths(build_dir):
    sections = read_sections(build_dir / "timing.rpt")
    if "worst path list" not in sections:
        raise ReportError(f"{build_dir.name}: missing section worst path list")
    print(f"{build_dir.name}")
    for index, lines in enumerate(split_paths(sections["worst path list"])):
        print_analysis(f"worst path {index + 1}", analyse_path(lines, "worst path list"))
    for section, lines in sections.items():
        if section.startswith("unit path "):
            print_analysis(section, analyse_path(lines, section))


# -----------------------------------------------------------------------------
# One build
# -----------------------------------------------------------------------------


def summarize(build_dir):
    name = build_dir.name
    sections = read_sections(build_dir / "timing.rpt")
    if name in ("slice", "input63"):
        kind = "slice"
    elif name in ("iq64", "cioq2"):
        kind = name
    else:
        kind = "unit"
    expected = COMMON_SECTIONS + [f"path {path}" for path in NAMED_PATHS[kind]]
    if kind in ("iq64", "cioq2"):
        expected.append("units")
    for section in expected:
        if section not in sections:
            raise ReportError(f"{name}: missing section {section}")

    counts = sections["counts"]
    summary = sections["summary"]
    result = {
        "cells": int(field(counts, "cells", "counts")),
        "flops": int(field(counts, "flops", "counts")),
        "macros": int(field(counts, "macros", "counts")),
        "tree": int(field(counts, "reset_tree_buffers", "counts")),
        "worst_slack": field(summary, "worst_slack", "summary"),
        "tns": field(summary, "tns", "summary"),
        "worst": parse_path(sections["worst path"], "worst path"),
        "resets": parse_resets(sections["resets"]),
        "crossings": parse_crossings(sections["crossings"]),
        "irq": parse_irq(sections["irq"]),
        "paths": {},
    }
    for path in NAMED_PATHS[kind]:
        section = f"path {path}"
        through = r"offer" if path == "grant_half" else None
        result["paths"][path] = parse_path(sections[section], section, through)
    if kind in ("iq64", "cioq2"):
        check_distribution(name, result["resets"])
        result["units"] = parse_units(sections["units"])
        for unit in result["units"]:
            if f"unit path {unit}" not in sections:
                raise ReportError(f"{name}: missing section unit path {unit}")
    return name, result


# -----------------------------------------------------------------------------
# Resets, clock crossings and irq
# -----------------------------------------------------------------------------

SLACK = rf"(none|{NUMBER})"


# In a scheduler build rst_n clears the root of the distribution alone, and
# the stages reset every other flop of the core.
def check_distribution(name, resets):
    core = resets.get("rst_n")
    stages = resets.get("stages")
    if core is None or core[0] != 1:
        raise ReportError(f"{name}: rst_n reaches {core and core[0]} reset pins, not the root alone")
    if stages is None or stages[0] == 0:
        raise ReportError(f"{name}: no reset pins behind the stages")


def parse_resets(lines):
    resets = {}
    for line in lines:
        if not line.strip():
            continue
        absent = re.match(r"^(\w+)\s+absent\s*$", line)
        match = re.match(rf"^(\w+)\s+endpoints\s+(\d+)\s+recovery\s+{SLACK}\s+removal\s+{SLACK}\s*$",
                         line)
        if absent:
            resets[absent.group(1)] = None
        elif match:
            port, endpoints, recovery, removal = match.group(1, 2, 3, 5)
            if int(endpoints) > 0 and "none" in (recovery, removal):
                raise ReportError(f"section resets: {port} has endpoints but no path")
            resets[port] = (int(endpoints), recovery, removal)
        else:
            raise ReportError(f"section resets: unparsed line {line!r}")
    for port in RESET_PORTS:
        if port not in resets:
            raise ReportError(f"section resets: no {port} line")
    return resets


def parse_crossings(lines):
    lines = [line for line in lines if line.strip()]
    if len(lines) == 1 and re.match(r"^pclk\s+absent\s*$", lines[0]):
        return None
    crossings = {}
    for line in lines:
        match = re.match(rf"^(\w+)\s+{SLACK}(?:\s+(\S+))?\s*$", line)
        if not match:
            raise ReportError(f"section crossings: unparsed line {line!r}")
        name, slack, end = match.group(1, 2, 4)
        if slack == "none" or not end:
            raise ReportError(f"section crossings: {name} has no path")
        crossings[name] = (float(slack), end)
    for name in CROSSINGS:
        if name not in crossings:
            raise ReportError(f"section crossings: no {name} line")
    return crossings


def parse_irq(lines):
    lines = [line for line in lines if line.strip()]
    if len(lines) == 1 and re.match(r"^irq\s+absent\s*$", lines[0]):
        return None
    if len(lines) != 1:
        raise ReportError("section irq: expected one line")
    match = re.match(rf"^irq\s+clock\s+(\w+)\s+setup\s+{SLACK}\s+hold\s+{SLACK}\s*$", lines[0])
    if not match:
        raise ReportError(f"section irq: unparsed line {lines[0]!r}")
    clock, setup, hold = match.group(1, 2, 4)
    if clock != "pclk":
        raise ReportError(f"section irq: timed against {clock}, not pclk")
    if "none" in (setup, hold):
        raise ReportError("section irq: no path")
    return float(setup), float(hold)


def parse_units(lines):
    units = {}
    for line in lines:
        if not line.strip():
            continue
        match = re.match(rf"^(u_\w+)\s+(none|{NUMBER})\s+(\d+)(?:\s+(\S+)\s+(\S+))?\s*$", line)
        if not match:
            raise ReportError(f"section units: unparsed line {line!r}")
        unit, slack, endpoints = match.group(1), match.group(2), int(match.group(4))
        if slack == "none":
            if endpoints > 0:
                raise ReportError(f"section units: {unit} has endpoints but no path")
            continue
        if not match.group(5):
            raise ReportError(f"section units: {unit} has no start and end")
        units[unit] = (float(slack), match.group(5), match.group(6))
    return units


def print_build(name, result):
    print(f"{name}")
    print(f"  worst slack   {result['worst_slack']:10.0f} ps")
    print(f"  total neg.    {result['tns']:10.0f} ps")
    print(f"  cells         {result['cells']:10d}")
    print(f"  flops         {result['flops']:10d}")
    print(f"  macros        {result['macros']:10d}")
    print(f"  reset tree    {result['tree']:10d} buffers")
    worst = result["worst"]
    print(f"  worst path    {worst['start']} -> {worst['end']}")
    for port, figures in result["resets"].items():
        if figures is None:
            print(f"  {port:13s} absent")
        else:
            endpoints, recovery, removal = figures
            print(f"  {port:13s} {endpoints:10d} endpoints  recovery {recovery:>6s}  "
                  f"removal {removal:>6s}")
    if result["crossings"] is None:
        print("  crossings     none (no pclk)")
    else:
        for name, (slack, end) in result["crossings"].items():
            print(f"  {name:13s} {slack:10.0f} ps  {end}")
    if result["irq"] is None:
        print("  irq           absent")
    else:
        print(f"  irq           setup {result['irq'][0]:6.0f}  hold {result['irq'][1]:6.0f}")
    for path, figures in result["paths"].items():
        line = f"  {path:24s} arrival {figures['arrival']:6.0f}  slack {figures['slack']:6.0f}"
        if "through" in figures:
            line += f"  at offer {figures['through']:6.0f}"
        print(line)
        print(f"  {'':24s} {figures['start']} -> {figures['end']}")
    for unit, (slack, start, end) in result.get("units", {}).items():
        print(f"  {unit:24s} worst slack {slack:6.0f}")
        print(f"  {'':24s} {start} -> {end}")


def main():
    arguments = sys.argv[1:]
    paths_only = bool(arguments) and arguments[0] == "--paths"
    if paths_only:
        arguments = arguments[1:]
    if not arguments:
        print("usage: synth_report.py [--paths] BUILD_DIR...", file=sys.stderr)
        return 2
    failed = False
    for argument in arguments:
        try:
            if paths_only:
                print_paths(Path(argument))
            else:
                print_build(*summarize(Path(argument)))
        except ReportError as error:
            print(f"synth_report: {error}", file=sys.stderr)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
