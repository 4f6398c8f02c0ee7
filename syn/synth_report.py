#!/usr/bin/env python3
# =============================================================================
# synth_report.py : per-build synthesis and timing summary
# =============================================================================

import re
import sys
from pathlib import Path

COMMON_SECTIONS = ["counts", "summary", "worst paths", "worst path"]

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
        "worst_slack": field(summary, "worst_slack", "summary"),
        "tns": field(summary, "tns", "summary"),
        "worst": parse_path(sections["worst path"], "worst path"),
        "paths": {},
    }
    for path in NAMED_PATHS[kind]:
        section = f"path {path}"
        through = r"offer" if path == "grant_half" else None
        result["paths"][path] = parse_path(sections[section], section, through)
    if kind in ("iq64", "cioq2"):
        result["units"] = parse_units(sections["units"])
    return name, result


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
    worst = result["worst"]
    print(f"  worst path    {worst['start']} -> {worst['end']}")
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
    if len(sys.argv) < 2:
        print("usage: synth_report.py BUILD_DIR...", file=sys.stderr)
        return 2
    failed = False
    for argument in sys.argv[1:]:
        try:
            name, result = summarize(Path(argument))
        except ReportError as error:
            print(f"synth_report: {error}", file=sys.stderr)
            failed = True
            continue
        print_build(name, result)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
