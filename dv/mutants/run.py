#!/usr/bin/env python3
# =============================================================================
# run.py : apply table mutants to copies and run their cases
# =============================================================================
"""Run the deliberate test bugs of mutants.tsv.

Each mutant is applied to a private copy of the tree under the build folder and
run against the case named in its row. The product files are never touched. A
mutant is killed when its case fails, the testbench cycle watchdog included. A
build error or a wall-clock time-out is reported as such and is no kill.
"""
import argparse
import pathlib
import shutil
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
COPIED = ["Makefile", "rtl", "dv", "sw", "syn"]


def apply(tree, row):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        hits = [n for n, text in enumerate(lines) if row["old"] in text]
        if len(hits) != 1:
            return False
        index = hits[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run(row, work, minutes):
    tree = work / row["id"] / "tree"
    shutil.rmtree(tree.parent, ignore_errors=True)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name)
        else:
            shutil.copy2(source, tree / name)
    if not apply(tree, row):
        return "line-gone"
    case = f"dv/tests/cases/{row['test']}.case"
    build = subprocess.run(["make", "-C", str(tree), "BUILD=build", "build/tb/iq64/Vtop"],
                           capture_output=True, text=True)
    (tree.parent / "build.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        return "no-build"
    try:
        test = subprocess.run(["make", "-C", str(tree), "BUILD=build", "test-top",
                               f"TOP_CASES={case}"], capture_output=True, text=True,
                              timeout=minutes * 60)
    except subprocess.TimeoutExpired:
        return "timeout"
    (tree.parent / "test.log").write_text(test.stdout + test.stderr)
    return "killed" if test.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all when empty")
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--minutes", type=int, default=30)
    args = parser.parse_args()

    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:]]
    rows = [row for row in rows if (not args.ids or row["id"] in args.ids)
            and (not args.unit or row["unit"] in args.unit)]
    if not rows:
        raise SystemExit("mutants: no rows selected")

    results = {}
    for row in rows:
        results[row["id"]] = run(row, pathlib.Path(args.work), args.minutes)
        print(f"{row['id']} {row['unit']} {row['test']}: {results[row['id']]}", flush=True)

    killed = sum(result == "killed" for result in results.values())
    other = len(results) - killed
    print(f"mutants: {killed} passed, {other} failed")
    raise SystemExit(0 if other == 0 else 1)


if __name__ == "__main__":
    main()
