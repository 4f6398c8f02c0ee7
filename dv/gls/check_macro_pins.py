#!/usr/bin/env python3
# =============================================================================
# check_macro_pins.py : macro model ports against LEF and Liberty
# =============================================================================
"""Usage: check_macro_pins.py PLATFORM_DIR MODEL.sv...

A missing view, an unparsed model or any difference fails the check.
"""

import re
import sys
from pathlib import Path

POWER_PINS = {"VDD", "VSS"}


def liberty_pins(path):
    text = path.read_text()
    widths = {
        name: int(width)
        for name, width in re.findall(
            r"type\s*\((\w+)\)\s*\{[^}]*?bit_width\s*:\s*(\d+)", text)
    }
    pins = {}
    edges = set()
    heads = list(re.finditer(r"\b(pin|bus)\s*\((\w+)\)", text))
    for index, head in enumerate(heads):
        end = heads[index + 1].start() if index + 1 < len(heads) else len(text)
        block = text[head.end():end]
        kind, name = head.groups()
        direction = re.search(r"direction\s*:\s*(\w+)", block).group(1)
        width = 1
        if kind == "bus":
            bus_type = re.search(r"bus_type\s*:\s*(\w+)", block).group(1)
            width = widths[bus_type]
        pins[name] = (direction, width)
        if direction == "output":
            edges.update(re.findall(r"timing_type\s*:\s*(\w+)", block))
    return pins, edges


def lef_pins(path):
    pins = {}
    for name in re.findall(r"^\s*PIN\s+(\w+)", path.read_text(), re.M):
        if name not in POWER_PINS:
            pins[name] = pins.get(name, 0) + 1
    return pins


def model_pins(path):
    ports = re.findall(
        r"^\s*(input|output)\s+logic\s*(?:\[\s*(\d+)\s*:\s*0\s*\])?\s*(\w+)",
        path.read_text(), re.M)
    return {name: (direction, int(msb) + 1 if msb else 1)
            for direction, msb, name in ports}


def main():
    platform = Path(sys.argv[1])
    models = [Path(arg) for arg in sys.argv[2:]]
    if not models:
        print("macro pins: no models given")
        return 1

    failures = 0
    for model in models:
        name = model.stem
        lib = platform / "lib" / "NLDM" / f"{name}.lib"
        lef = platform / "lef" / f"{name}.lef"
        if not lib.is_file() or not lef.is_file():
            print(f"FAIL {name}: no Liberty or LEF view")
            failures += 1
            continue

        ports = model_pins(model)
        expected, edges = liberty_pins(lib)
        bits = lef_pins(lef)
        problems = []
        if not ports:
            problems.append("no ports parsed from the model")
        if ports != expected:
            problems.append(f"Liberty {sorted(expected.items())}")
        if edges != {"rising_edge"}:
            problems.append(f"output arcs {sorted(edges)}, not rising_edge only")
        if {pin: width for pin, (_, width) in ports.items()} != bits:
            problems.append(f"LEF {sorted(bits.items())}")

        if problems:
            failures += 1
            print(f"FAIL {name}: model {sorted(ports.items())}")
            for problem in problems:
                print(f"  {problem}")
        else:
            print(f"ok   {name}: {len(ports)} pins, {sum(bits.values())} bits")

    print(f"macro pins: {len(models) - failures} of {len(models)} models match")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
