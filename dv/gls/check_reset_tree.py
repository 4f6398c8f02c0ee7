#!/usr/bin/env python3
# =============================================================================
# check_reset_tree.py : core reset distribution in the netlist
# =============================================================================
"""Usage: check_reset_tree.py NETLIST.v

Follows rst_n of the lps_top module of the netlist through the root flop and
its copies. An unparsed netlist or any break of the tree fails the check.
"""

import re
import sys
from collections import Counter, defaultdict

CELL = re.compile(
    r"((?:\n  \(\*[^\n]*\*\))*)\n  (\\\S+ |\S+)\s+(\\\S+ |\S+)\s*\((.*?)\n  \);",
    re.S)
PIN = re.compile(r"\.(\w+)\((.*?)\)\s*(?:,|$)", re.S)
RESET_PINS = ("RESETN", "SETN")
OUTPUT_PINS = ("Y", "QN", "Q", "H", "L")

unit_counts = {}


def fail(message):
    print(f"reset tree: FAIL, {message}")
    sys.exit(1)


def parse(module):
    cells = {}
    for attributes, kind, name, body in CELL.findall(module):
        pins = {pin: net.strip() for pin, net in PIN.findall(body.strip())}
        cells[name.strip()] = (kind.strip(), pins, "keep" in attributes)
    return cells


def modules(text):
    found = {}
    for module in re.split(r"\n(?=module )", text):
        head = re.match(r"module (\\\S+ |\S+?)\s*\(", module)
        if head:
            found[head.group(1).strip()] = parse(module)
    return found


def is_flop(kind):
    return "DFF" in kind


def is_flop_reset(kind, pin):
    return is_flop(kind) and pin in RESET_PINS


def flop_name(name):
    return name.lstrip("\\").split("$")[0]


def is_wire(kind):
    return kind.startswith(("INV", "BUF"))


def load_map(cells):
    loads = defaultdict(list)
    for name, (_, pins, _) in cells.items():
        for pin, net in pins.items():
            if pin not in OUTPUT_PINS:
                loads[net].append((name, pin))
    return loads


def reach(cells, loads, net):
    found = []
    for name, pin in loads[net]:
        kind, pins, _ = cells[name]
        if is_wire(kind) and pin == "A":
            found += reach(cells, loads, pins["Y"])
        else:
            found.append((name, pin))
    return found


def unit_flops(netlist, kind):
    """Flops of a module and its submodules reset from its rst_n port."""
    if kind not in unit_counts:
        cells = netlist.get(kind, {})
        loads = load_map(cells)
        total = 0
        for name, pin in reach(cells, loads, "rst_n"):
            sub = cells[name][0]
            if is_flop_reset(sub, pin):
                total += 1
            elif pin == "rst_n":
                total += unit_flops(netlist, sub)
        unit_counts[kind] = total
    return unit_counts[kind]


def main():
    netlist = modules(open(sys.argv[1]).read())
    core = [kind for kind in netlist if kind.startswith("\\lps_top$")]
    if len(core) != 1:
        fail(f"{len(core)} lps_top modules in the netlist, 1 expected")
    cells = netlist[core[0]]
    if not cells:
        fail("no cells parsed in lps_top")
    loads = load_map(cells)

    def output(name):
        pins = cells[name][1]
        return pins.get("QN", pins.get("Q"))

    # root
    root_loads = loads["rst_n"]
    if len(root_loads) != 1:
        fail(f"rst_n has {len(root_loads)} loads in lps_top, 1 expected")
    root, root_pin = root_loads[0]
    if not is_flop_reset(cells[root][0], root_pin):
        fail(f"rst_n reaches {root} pin {root_pin}, not the reset of a flop")

    # copies
    copies = []
    for name, pin in reach(cells, loads, output(root)):
        kind, _, keep = cells[name]
        if not is_flop_reset(kind, pin):
            fail(f"root output reaches {name} pin {pin}, not the reset of a flop")
        if not keep:
            fail(f"copy {name} has no keep attribute")
        copies.append(name)
    if not copies:
        fail("root output reaches no copy")

    # loads of each copy
    reset_by = {}
    rows = []
    for copy in sorted(copies, key=lambda c: [int(n) if n.isdigit() else n
                                                for n in re.split(r"(\d+)", c)]):
        flops = 0
        units = []
        logic = 0
        unit_total = 0
        for name, pin in reach(cells, loads, output(copy)):
            kind = cells[name][0]
            if is_flop_reset(kind, pin):
                flops += 1
            elif kind.startswith("\\lps_") and pin == "rst_n":
                units.append(name.lstrip("\\"))
                reset_by[name] = copy
                unit_total += unit_flops(netlist, kind)
            else:
                logic += 1
        if flops + unit_total == 0:
            fail(f"copy {copy} resets no flop")
        rows.append((flop_name(copy), flops, unit_total, logic, units))

    # every unit instance behind a copy, one copy per RTL unit
    owner = {}
    for name, (kind, pins, _) in cells.items():
        if "rst_n" not in pins:
            continue
        if name not in reset_by:
            fail(f"rst_n of {name} does not come from a copy")
        unit = name.lstrip("\\").split(".")[0]
        if owner.setdefault(unit, reset_by[name]) != reset_by[name]:
            fail(f"{unit} is reset by {owner[unit]} and {reset_by[name]}")
    for copy in copies:
        units = {unit for unit, by in owner.items() if by == copy}
        if len(units) > 1:
            fail(f"{copy} resets {len(units)} units: {' '.join(sorted(units))}")

    print(f"  {'Copy':24} {'Top flops':>9} {'Unit flops':>10} {'Logic':>5}  Instances")
    for copy, flops, unit_total, logic, units in rows:
        print(f"  {copy:24} {flops:9} {unit_total:10} {logic:5}  {' '.join(units)}")
    total = sum(row[1] + row[2] for row in rows)
    print(f"reset tree: PASS, root {flop_name(root)} and {len(copies)} copies,"
          f" {total} flops behind the copies")


if __name__ == "__main__":
    main()
