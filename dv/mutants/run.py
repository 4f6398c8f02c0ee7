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

A row whose test is ``eqy`` is not simulated. Its unit is proved equivalent to
the mutated copy by eqy instead, and a proof that fails or does not finish
fails the run.
"""
import argparse
import concurrent.futures
import difflib
import os
import pathlib
import re
import resource
import shutil
import subprocess
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
KNOWN = ROOT / "dv/mutants/known.tsv"
COPIED = ["Makefile", "rtl", "dv", "sw"]
# Configurations of the equivalence proofs. The flow proves each row in a
# small configuration where its line is live, and --wide adds the 8-port test
# configurations. lps_credit keeps its counters only with two engines.
PROOF_FLOW = {"lps_credit": ["LPS_CFG_CIOQ8"]}
PROOF_FLOW_DEFAULT = ["LPS_CFG_FORMAL"]
PROOF_WIDE = {"lps_credit": []}
PROOF_WIDE_DEFAULT = ["LPS_CFG_IQ8", "LPS_CFG_CIOQ8"]
# The ITM has no formal configuration, so its rows are proved at 8 outputs.
PROOF_FLOW_ITM = ["LPS_ITM_CFG_IQ8"]
PROOF_WIDE_ITM = ["LPS_ITM_CFG_CIOQ8"]

# commit whose RTL each draw read, by the first row id of the draw
DRAWS = [(1, "f63e6de783593566c68d3444cd8022de8e5c9644"),
         (31, "14b525c95a9d52d4db46624468068ee257c3839b"),
         (41, "249cc1e540c5db432a637eff2fafcb52a3da9a88"),
         (44, "53f34ebf2c826dd1a18f2363f61058528ebf9342"),
         (45, "91532a95826b0d89ced6fdcd9bdf6e1c3b7a53e6"),
         (46, "f6ca7d1128cc31d8e68e5d8acadfc6f200801f78"),
         (47, "4a26d5b75d8c53f915cdd6ba5c2df5f032196e74"),
         (65, "710d12fc7957bb42777c966139c8d7687a334211"),
         (79, "c0c29f8a9f08ab322a907086dc014e29b8777ef1"),
         (83, "a4ca92e0e5130f68f237aac2bda66faa0df3929a"),
         (85, "a4817b83903ed9c4748ef4fddc85944ec28dcffb"),
         (86, "543a4b6f52732d2fb8a925757e22c04b96dacd49"),
         (88, "7646be7497c7e419513c2e8c990eb95a1ab85df6"),
         (91, "a27c283cea506bd3a3b9e8f7a6dc131fa3c8ca12"),
         (93, "e674edf54e8c06012dbf258c7b6b61a557a5fab7")]

# A row whose line an edit left with too little unchanged context to follow is
# placed again by hand, by id, with the commit of that check and its line there.
ANCHORS = {"M05": ("7646be7497c7e419513c2e8c990eb95a1ab85df6", 491)}


def draw_commit(row):
    number = int(row["id"][1:])
    return [commit for first, commit in DRAWS if number >= first][-1]


def read_tsv(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def drawn_line(row, lines):
    """Index of the drawn line in the current file, or None when it is gone.

    The row's line number holds at the draw. Later edits move lines, so the
    file as it was at the draw is matched against the current one and the
    drawn line is followed to its new place.
    """
    commit, line = ANCHORS.get(row["id"], (draw_commit(row), int(row["line"])))
    index = line - 1
    if index < len(lines) and row["old"] in lines[index]:
        return index
    drawn = subprocess.run(["git", "-C", str(ROOT), "show", f"{commit}:{row['file']}"],
                           capture_output=True, text=True)
    if drawn.returncode == 0:
        matcher = difflib.SequenceMatcher(None, drawn.stdout.splitlines(keepends=True), lines,
                                          autojunk=False)
        # a lone matching line is no evidence that the drawn line survived
        for old_start, new_start, size in matcher.get_matching_blocks():
            if size >= 3 and old_start <= index < old_start + size:
                moved = new_start + index - old_start
                return moved if row["old"] in lines[moved] else None
        return None
    hits = [n for n, text in enumerate(lines) if row["old"] in text]
    return hits[0] if len(hits) == 1 else None


def apply(tree, row):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = drawn_line(row, lines)
    if index is None:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def case_build(case):
    match = re.search(r"^build\s+(\S+)", case.read_text(), re.MULTILINE)
    if not match:
        raise SystemExit(f"mutants: {case} names no build")
    return match.group(1)


def case_bench(case):
    """Build folder of the testbench that runs a case."""
    return "itm_tb" if case.name.startswith("itm_") else "tb"


def build_env(work):
    """Environment of a mutant build, with ccache where it is installed.

    Every mutant compiles the same testbench and mostly the same model code,
    so a shared compiler cache saves most of each build. Under make the cache
    of the main builds is taken over, otherwise one is kept in the work folder.
    """
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(work / "ccache"))
        env.setdefault("CCACHE_BASEDIR", str(work))
        env["CCACHE_NOHASHDIR"] = "1"
        env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return env


def make_command(tree, target):
    return ["make", "-C", str(tree), "BUILD=build", "JOBS=1", target]


def run_unit(row, tree, work, minutes):
    """Run a unit testbench target against the mutant. Its failure kills it."""
    try:
        test = subprocess.run(make_command(tree, row["test"]), capture_output=True, text=True,
                              timeout=minutes * 60, env=build_env(work))
    except subprocess.TimeoutExpired:
        return "timeout"
    (tree.parent / "test.log").write_text(test.stdout + test.stderr)
    # Verilator and compiler errors carry a column, assertion failures do not.
    # A warning stops Verilator too, and then it exits with a count.
    output = test.stdout + test.stderr
    # A misspelt target fails make too, and must not count as a kill.
    if "No rule to make target" in output:
        return "no-test"
    if (re.search(r"^%Error[-\w]*: \S+:\d+:\d+:", output, re.MULTILINE) or ": error: " in output
            or "%Error: Exiting due to" in output):
        return "no-build"
    shutil.rmtree(tree / "build", ignore_errors=True)
    return "killed" if test.returncode != 0 else "survived"


def proof_script(module, config, rtl):
    itm = config.startswith("LPS_ITM_")
    package = "lps_itm_pkg" if itm else "lps_pkg"
    listing = "rtl/lps_itm_cioq2.f" if itm else "rtl/lps_cioq2.f"
    files = " ".join(str(rtl / pathlib.Path(name).name) for name in proof_sources(listing))
    return (f"read_slang -D SYNTHESIS {files} --top {module} -G CFG={package}::{config}\n"
            f"prep -flatten -top {module}\n"
            "memory_map\n"
            "opt_clean\n")


def proof_sources(listing):
    listed = (ROOT / listing).read_text().split()
    return [name for name in listed if not name.endswith("_top.sv")]


def prove(row, tree, configs, minutes):
    """Prove the unit of the row equal to its mutated copy in each configuration."""
    if not shutil.which("eqy"):
        return "no-eqy"
    module = pathlib.Path(row["file"]).stem
    for config in configs:
        name = f"eqy_{config.lower()}"
        spec = tree.parent / f"{name}.eqy"
        spec.write_text(
            "[gold]\n" + proof_script(module, config, ROOT / "rtl") + "\n"
            "[gate]\n" + proof_script(module, config, tree / "rtl") + "\n"
            "[strategy sat]\nuse sat\ndepth 5\n")
        try:
            proof = subprocess.run(["eqy", "-f", "-j", "2", "-d", name, spec.name],
                                   cwd=tree.parent, capture_output=True, text=True,
                                   timeout=minutes * 60)
        except subprocess.TimeoutExpired:
            return f"timeout in {config}"
        (tree.parent / f"{name}.log").write_text(proof.stdout + proof.stderr)
        if proof.returncode != 0 or "Successfully proved designs equivalent" not in proof.stdout:
            return f"not-proved in {config}"
    return "proved"


def run(row, work, minutes, wide=False):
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

    if row["test"] == "eqy":
        if row["unit"].startswith("lps_itm_"):
            flow, extra = PROOF_FLOW_ITM, PROOF_WIDE_ITM
        else:
            flow = PROOF_FLOW.get(row["unit"], PROOF_FLOW_DEFAULT)
            extra = PROOF_WIDE.get(row["unit"], PROOF_WIDE_DEFAULT)
        configs = list(flow)
        if wide:
            configs += [config for config in extra if config not in configs]
        return prove(row, tree, configs, minutes)

    if row["test"].startswith("test-unit-"):
        return run_unit(row, tree, work, minutes)

    case = tree / "dv/tests/cases" / f"{row['test']}.case"
    if not case.exists():
        return "no-case"
    binary = tree / "build" / case_bench(case) / case_build(case) / "Vtop"
    make = subprocess.run(make_command(tree, binary.relative_to(tree).as_posix()),
                          capture_output=True, text=True, env=build_env(work))
    (tree.parent / "build.log").write_text(make.stdout + make.stderr)
    if make.returncode != 0:
        return "no-build"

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
    parser.add_argument("--test", help="run the selected rows against this test instead")
    parser.add_argument("--wide", action="store_true",
                        help="prove the eqy rows in the 8-port test configurations too")
    args = parser.parse_args()

    rows = [row for row in read_tsv(TABLE) if (not args.ids or row["id"] in args.ids)
            and (not args.unit or row["unit"] in args.unit)]
    if not rows:
        raise SystemExit("mutants: no rows selected")
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    known = {row["id"]: row for row in read_tsv(KNOWN)} if KNOWN.exists() else {}

    def timed(row):
        start = time.monotonic()
        result = run(row, work, args.minutes, args.wide)
        return result, time.monotonic() - start

    # The proofs take longest, so they are started first.
    work = pathlib.Path(args.work)
    started = sorted(rows, key=lambda row: row["test"] != "eqy")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = dict(zip([row["id"] for row in started], pool.map(timed, started)))
    results = {name: result for name, (result, _) in outcomes.items()}

    failed = 0
    for row in rows:
        result = results[row["id"]]
        note = ""
        if result not in ("killed", "proved"):
            entry = known.get(row["id"])
            if result == "survived" and entry:
                note = f" (known, {entry['status']}: {entry['reason']})"
            else:
                failed += 1
        seconds = outcomes[row["id"]][1]
        print(f"{row['id']} {row['unit']:14} {row['test']:24} {seconds:6.0f} s  {result}{note}",
              flush=True)

    killed = sum(result == "killed" for result in results.values())
    proved = sum(result == "proved" for result in results.values())
    print(f"mutants: {killed} killed, {proved} proved equivalent, "
          f"{len(rows) - killed - proved - failed} known survivors, {failed} failed")

    # CPU time of the builds, cases and proofs, every job included
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {usage.ru_utime + usage.ru_stime:.0f} s CPU")
    raise SystemExit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
