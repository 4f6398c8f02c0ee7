#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants into the mutant table
# =============================================================================
"""Draw mutant lines with shuf and append them to mutants.tsv.

Every row is a deliberate test bug. It is applied to a copy of rtl/ by run.py,
never to the product. Rows already in the table are kept, and a new draw only
adds rows.
"""
import argparse
import pathlib
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
# top-level case that each unit's mutants are run against
UNIT_CASE = {"lps_link_rx": "link_faults_p8", "lps_csr": "class_quanta", "lps_req": "class_quanta",
             "lps_credit": "light_random_c8", "lps_reset": "reset_release_p8",
             "lps_itm_pack": "test-unit-itm-pack", "lps_itm_qm": "test-unit-itm-qm"}
UNITS = ["lps_link_rx", "lps_voq_image", "lps_req", "lps_match", "lps_credit",
         "lps_grant_tx", "lps_align", "lps_csr", "lps_reset"]

# fixed operator list, tried in this order from the row's starting point
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-gt", r">=", ">"),
    ("inc-dec", r"\+ 1'b1|\+ 1\b", "- 1"),
    ("dec-inc", r"- 1'b1|- 1\b", "+ 1"),
    ("not-drop", r"!(?!=)", ""),
    ("bitand-or", r"(?<![&])&(?![&])", "|"),
    ("bitor-and", r"(?<![|])\|(?![|])", "&"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
]
CONTROL = re.compile(r"\b(if|case|state|else)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|assert|a_\w+:|assume|cover|`|import|module|endmodule|input|output|"
                  r"parameter|localparam|typedef)")
# a generate loop bound moved past the array never builds
GENERATE = re.compile(r"\bgenvar\b")
# nor does a flipped configuration check, whose block stops the elaboration
CHECK = re.compile(r"^\s*\$(error|fatal)\b")


def unit_of(path, units=UNITS):
    name = path.stem
    for unit in sorted(units, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return None


def candidates(units=UNITS):
    rows = []
    for path in sorted((ROOT / "rtl").glob("lps_*.sv")):
        unit = unit_of(path, units)
        if unit is None:
            continue
        in_asserts = False
        lines = path.read_text().splitlines()
        for number, text in enumerate(lines, 1):
            if "ifndef SYNTHESIS" in text:
                in_asserts = True
            if in_asserts or SKIP.match(text) or GENERATE.search(text):
                continue
            if number < len(lines) and CHECK.match(lines[number]):
                continue
            code = text.split("//")[0]
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((unit, path.relative_to(ROOT).as_posix(), number, kind, code.rstrip()))
    return rows


def shuffled(rows, seed):
    listing = "\n".join(str(index) for index in range(len(rows)))
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile() as random_file:
        random_file.write(source)
        random_file.flush()
        order = subprocess.run(["shuf", f"--random-source={random_file.name}"], input=listing,
                               capture_output=True, text=True, check=True).stdout.split()
    return [rows[int(index)] for index in order]


def mutate(code, start):
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            return name, code[:match.start()] + replacement + code[match.end():]
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="lipsia-mutants-first-draw")
    parser.add_argument("--test", default="light_random_p8")
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw every row of this kind, to refill the rows of one kind")
    parser.add_argument("--units", help="comma-separated units to draw from, the scheduler units by default")
    args = parser.parse_args()
    units = args.units.split(",") if args.units else UNITS

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(line.split("\t")[2], line.split("\t")[6]) for line in existing}
    rows = [row for row in shuffled(candidates(units), args.seed)
            if (row[1], row[4].strip()) not in taken]
    control = [row for row in rows if row[3] == "control"]
    data = [row for row in rows if row[3] == "data"]

    picked = []
    per_kind = args.count if args.kind else args.count // 2
    pools = {"control": [control], "data": [data]}.get(args.kind, [control, data])
    for pool in pools:
        units_seen = {}
        for row in pool:
            if len([p for p in picked if p[3] == row[3]]) >= per_kind:
                break
            if units_seen.get(row[0], 0) >= max(2, per_kind // len(units) + 1):
                continue
            units_seen[row[0]] = units_seen.get(row[0], 0) + 1
            picked.append(row)

    lines = existing[:]
    first = max((int(line.split("\t")[0][1:]) for line in existing), default=0) + 1
    for index, (unit, path, number, kind, code) in enumerate(picked, first):
        operator, new = mutate(code.strip(), index)
        if operator is None:
            continue
        lines.append("\t".join([f"M{index:02d}", unit, path, str(number), kind, operator,
                                code.strip(), new, UNIT_CASE.get(unit, args.test)]))
    header = "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest"
    TABLE.write_text("\n".join([header] + lines) + "\n")
    print(f"mutants: {len(lines) - len(existing)} drawn, {len(lines)} in table")


if __name__ == "__main__":
    main()
