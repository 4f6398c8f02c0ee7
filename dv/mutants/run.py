#!/usr/bin/env python3
# =============================================================================
# run.py : apply table mutants to copies and run their cases
# =============================================================================
"""Run the deliberate test bugs of mutants.tsv.

Each mutant is applied to a private copy of the tree under the work folder and
run against the case named in its row, on the build that the case names. The
product files are never touched. A mutant is killed when its case fails, the
testbench cycle watchdog included. A build error or a wall-clock time-out is
reported as such and is no kill. A mutant listed in known.tsv that survives is
reported with its reason and does not fail the run.
"""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
KNOWN = ROOT / "dv/mutants/known.tsv"
COPIED = ["Makefile", "rtl", "dv", "sw"]


def read_tsv(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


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


def case_build(case):
    match = re.search(r"^build\s+(\S+)", case.read_text(), re.MULTILINE)
    if not match:
        raise SystemExit(f"mutants: {case} names no build")
    return match.group(1)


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

    case = tree / "dv/tests/cases" / f"{row['test']}.case"
    if not case.exists():
        return "no-case"
    build = case_build(case)
    make = subprocess.run(["make", "-C", str(tree), "BUILD=build", "JOBS=1",
                           f"build/tb/{build}/Vtop"], capture_output=True, text=True)
    (tree.parent / "build.log").write_text(make.stdout + make.stderr)
    if make.returncode != 0:
        return "no-build"

    binary = tree / "build/tb" / build / "Vtop"
    try:
        test = subprocess.run([str(binary), "+verilator+rand+reset+2", f"+case={case}"],
                              capture_output=True, text=True, timeout=minutes * 60)
    except subprocess.TimeoutExpired:
        return "timeout"
    (tree.parent / "test.log").write_text(test.stdout + test.stderr)
    shutil.rmtree(tree / "build", ignore_errors=True)
    return "killed" if test.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all when empty")
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--minutes", type=int, default=20)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    rows = [row for row in read_tsv(TABLE) if (not args.ids or row["id"] in args.ids)
            and (not args.unit or row["unit"] in args.unit)]
    if not rows:
        raise SystemExit("mutants: no rows selected")
    known = {row["id"]: row for row in read_tsv(KNOWN)} if KNOWN.exists() else {}

    work = pathlib.Path(args.work)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip([row["id"] for row in rows],
                           pool.map(lambda row: run(row, work, args.minutes), rows)))

    failed = 0
    for row in rows:
        result = results[row["id"]]
        note = ""
        if result != "killed":
            entry = known.get(row["id"])
            if result == "survived" and entry:
                note = f" (known, {entry['status']}: {entry['reason']})"
            else:
                failed += 1
        print(f"{row['id']} {row['unit']:14} {row['test']:24} {result}{note}", flush=True)

    killed = sum(result == "killed" for result in results.values())
    print(f"mutants: {killed} killed, {len(rows) - killed - failed} known survivors, "
          f"{failed} failed")
    raise SystemExit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
