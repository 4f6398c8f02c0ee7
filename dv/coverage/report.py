#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover-point coverage report
# =============================================================================
import argparse
import os
import sys


class ReportError(Exception):
    pass


# =============================================================================
# Input files
# =============================================================================

def read_info(path):
    """Return {file: {line: count}} from the DA records of an lcov file."""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    files = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("TN:"):
                continue
            try:
                if line.startswith("SF:"):
                    current = files.setdefault(os.path.normpath(line[3:]), {})
                elif line == "end_of_record":
                    current = None
                elif line.startswith("DA:"):
                    fields = line[3:].split(",")
                    source_line, count = int(fields[0]), int(fields[1])
                    current[source_line] = current.get(source_line, 0) + count
                elif line.split(":", 1)[0] in ("BRDA", "LF", "LH", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH"):
                    continue
                else:
                    raise ValueError("unknown record")
            except (ValueError, TypeError, IndexError) as error:
                raise ReportError(f"{path}:{number}: cannot parse '{line}' ({error})")
    if not files:
        raise ReportError(f"{path}: no source files")
    return files


def read_points(path, spans=None):
    """Return the points of a data file summed over instances, as
    {(type, file, line, column, name): count}. The source lines that each
    point names (its S field) are added to spans when given."""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ReportError(f"{path}: not a coverage data file")
        for number, raw in enumerate(handle, 2):
            line = raw.rstrip("\n")
            if not line:
                continue
            try:
                if not line.startswith("C '"):
                    raise ValueError("no point record")
                body, count = line[3:].rsplit("' ", 1)
                keys = {}
                for item in body.split("\x01"):
                    if item:
                        key, value = item.split("\x02", 1)
                        keys[key] = value
                key = (keys["t"], os.path.normpath(keys["f"]), int(keys["l"]), keys.get("n", ""), keys.get("o", ""))
                hits = int(count)
            except (ValueError, KeyError) as error:
                raise ReportError(f"{path}:{number}: cannot parse point ({error})")
            points[key] = points.get(key, 0) + hits
            if spans is not None:
                spans.setdefault(key, set()).update(span_lines(keys.get("S", "")))
    return points


def span_lines(text):
    """Lines of an S field such as 127-129,131."""
    lines = []
    for part in text.split(","):
        if part:
            first, _, last = part.partition("-")
            lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, root):
    """Return a list of (file, first, last, reason). The first and last lines
    of a range must still hold their anchor text, so that an RTL edit that
    moves the lines is caught instead of excluding other code."""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 5 or not all(field.strip() for field in fields):
                raise ReportError(f"{path}:{number}: expected file, lines, two anchors and a reason")
            source, span, first_anchor, last_anchor, reason = fields
            try:
                first, _, last = span.partition("-")
                first = int(first)
                last = int(last) if last else first
            except ValueError:
                raise ReportError(f"{path}:{number}: bad line range '{span}'")
            source_path = os.path.join(root, source)
            if not os.path.isfile(source_path):
                raise ReportError(f"{path}:{number}: {source} not found")
            with open(source_path, encoding="utf-8") as source_file:
                text = source_file.read().split("\n")
            if not 1 <= first <= last <= len(text):
                raise ReportError(f"{path}:{number}: lines {span} are outside {source}")
            if first_anchor not in text[first - 1] or last_anchor not in text[last - 1]:
                raise ReportError(f"{path}:{number}: {source} lines {span} no longer hold their anchors")
            exclusions.append((os.path.normpath(source), first, last, reason.strip()))
    return exclusions


def check_cases(data_dir, build):
    """Every listed case of the build must have left its data file."""
    folder = os.path.join(data_dir, build)
    listing = os.path.join(folder, "cases.list")
    if not os.path.isfile(listing):
        raise ReportError(f"{listing}: missing")
    with open(listing, encoding="utf-8") as handle:
        cases = [line.strip() for line in handle if line.strip()]
    if not cases:
        raise ReportError(f"{listing}: no cases")
    missing = [case for case in cases if not os.path.isfile(os.path.join(folder, case + ".dat"))]
    if missing:
        raise ReportError(f"{build}: no coverage data from {', '.join(missing)}")
    if any(name.endswith(".start") for name in os.listdir(folder)):
        missing = [case for case in cases if not os.path.isfile(os.path.join(folder, case + ".start"))]
        if missing:
            raise ReportError(f"{build}: no counts at reset from {', '.join(missing)}")
    left = os.path.join(folder, "left.list")
    if os.path.isfile(left):
        with open(left, encoding="utf-8") as handle:
            for line in handle:
                if line.strip():
                    print(f"coverage {build}: left out {line.strip()}")
    status = os.path.join(folder, "cases.rc")
    if not os.path.isfile(status):
        raise ReportError(f"{status}: missing")
    codes = {}
    with open(status, encoding="utf-8") as handle:
        for line in handle:
            name, _, code = line.strip().partition(" ")
            codes[name] = code
    if set(codes) != set(cases):
        raise ReportError(f"{status}: does not list the runs of {listing}")
    failed = [f"{name} (exit {code})" for name, code in sorted(codes.items()) if code != "0"]
    return cases, failed


# =============================================================================
# Figures
# =============================================================================

def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}" if total else "     -"


def ranges(lines):
    """Text such as 51-54, 239 for a sorted list of lines."""
    parts = []
    for line in lines:
        if parts and line == parts[-1][1] + 1:
            parts[-1][1] = line
        else:
            parts.append([line, line])
    return ", ".join(str(first) if first == last else f"{first}-{last}" for first, last in parts)


def excluded(exclusions, source, line):
    return any(source == e_file and e_first <= line <= e_last for e_file, e_first, e_last, _ in exclusions)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True, help="lcov file of the merged data")
    parser.add_argument("--merged", required=True, help="merged data file of every run")
    parser.add_argument("--start", required=True, help="merged data file of the counts at reset")
    parser.add_argument("--data", required=True, help="folder of the per-run data files")
    parser.add_argument("--runs", nargs="+", required=True, help="folders of runs under --data")
    parser.add_argument("--points", nargs="+", required=True, help="BUILD=FILE, merged data of a build")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--target", type=float, required=True)
    args = parser.parse_args()

    try:
        for folder in args.runs:
            cases, failed = check_cases(args.data, folder)
            print(f"coverage {folder}: {len(cases)} runs with data", end="")
            print(f", failing: {', '.join(failed)}" if failed else "")
        info = read_info(args.info)
        spans = {}
        merged = read_points(args.merged, spans)
        start = read_points(args.start)
        exclusions = read_exclusions(args.exclusions, ".")
        builds, build_points = [], []
        for item in args.points:
            build, _, path = item.partition("=")
            if not path:
                raise ReportError(f"--points {item}: expected BUILD=FILE")
            builds.append(build)
            build_points.append(read_points(path))
    except ReportError as error:
        print(f"coverage: {error}")
        return 1

    # -------------------------------------------------------------------------
    # Lines and branches per file
    # -------------------------------------------------------------------------
    branches = {}
    later = set()
    for key, hits in merged.items():
        kind, source, line, column, name = key
        if kind == "branch":
            branches.setdefault(source, {})[(line, column, name)] = (hits, hits - start.get(key, 0))
        if kind in ("line", "branch") and hits > start.get(key, 0):
            later.update((source, span_line) for span_line in spans.get(key, ()))

    rows = []
    unreached = []
    totals = [0] * 10
    used = set()
    for source in sorted(os.path.normpath(path) for path in args.rtl):
        lines = {line: (hits, int((source, line) in later)) for line, hits in info.get(source, {}).items()}
        arms = branches.get(source, {})
        kept_lines = [hits for line, hits in lines.items() if not excluded(exclusions, source, line)]
        kept_arms = [hits for key, hits in arms.items() if not excluded(exclusions, source, key[0])]
        figures = [
            sum(1 for hits in kept_lines if hits[0] > 0), len(kept_lines),
            sum(1 for hits in kept_arms if hits[0] > 0), len(kept_arms),
            len(lines) - len(kept_lines), len(arms) - len(kept_arms),
            sum(1 for hits in kept_lines if hits[1] > 0), len(kept_lines),
            sum(1 for hits in kept_arms if hits[1] > 0), len(kept_arms),
        ]
        for e_file, e_first, e_last, _ in exclusions:
            if e_file == source and any(e_first <= line <= e_last for line in list(lines) + [key[0] for key in arms]):
                used.add((e_file, e_first, e_last))
        totals = [total + value for total, value in zip(totals, figures)]
        rows.append((source, figures, bool(lines or arms)))
        unreached.append((source, [line for line, hits in sorted(lines.items())
                                   if hits[1] == 0 and not excluded(exclusions, source, line)]))

    def cells(figures):
        line_hit, line_all, branch_hit, branch_all, line_out, branch_out = figures[:6]
        after_lines, _, after_branches, _ = figures[6:]
        return (f"{line_hit:>6}/{line_all:<6}{percent(line_hit, line_all):>7}"
                f"{branch_hit:>6}/{branch_all:<6}{percent(branch_hit, branch_all):>7}"
                f"{line_out:>7}{branch_out:>6}"
                f"{percent(after_lines, line_all):>9}{percent(after_branches, branch_all):>9}")

    width = max(len(source) for source, _, _ in rows) + 2
    print()
    print(f"{'':<{width}}{'':>46}{'Excluded':>13}{'After reset':>18}")
    print(f"{'File':<{width}}{'Lines':>13}{'%':>7}{'Branches':>13}{'%':>7}{'Lines':>7}{'Br.':>6}"
          f"{'Lines %':>9}{'Br. %':>9}")
    for source, figures, present in rows:
        if not present:
            print(f"{source:<{width}}  no line or branch points")
            continue
        print(f"{source:<{width}}{cells(figures)}")
    print(f"{'Total':<{width}}{cells(totals)}")

    print()
    print("A line is a source line with a line count (DA record of verilator_coverage --write-info).")
    print("A branch is a point of type branch: one arm of an if or else if, an else, a case item,")
    print("or one side of a ?: operator. Instances and runs are merged.")
    print("After reset leaves out the counts that the top-level runs had at their first clock")
    print("edge in reset, which come from the evaluation of the random initial state. A line")
    print("then counts when a point that names it in its line span gained a count.")

    # A miss is printed and not returned, because only a run that cannot
    # complete fails the target.
    line_all, branch_all = totals[1], totals[3]
    for kind, hit, count in (("lines", totals[0], line_all), ("branches", totals[2], branch_all),
                             ("lines after reset", totals[6], line_all),
                             ("branches after reset", totals[8], branch_all)):
        share = 100.0 * hit / count if count else 0.0
        verdict = "met" if share >= args.target else "MISSED"
        print(f"coverage {kind}: {share:.1f}% ({hit} of {count}) against the target of "
              f"{args.target:.0f}%, {verdict}")

    print()
    print("Lines without a count after reset:")
    for source, missed in unreached:
        if missed:
            print(f"  {source:<{width}}{ranges(missed)}")

    for e_file, e_first, e_last, reason in exclusions:
        if (e_file, e_first, e_last) not in used:
            print(f"coverage: exclusion {e_file}:{e_first}-{e_last} holds no point in this data")

    # -------------------------------------------------------------------------
    # Cover points
    # -------------------------------------------------------------------------
    user = [{key[4]: hits for key, hits in points.items() if key[0] == "user"} for points in build_points]
    names = sorted({name for points in user for name in points})
    name_width = max([len(name) for name in names] + [10]) + 2
    print()
    print(f"{'Cover point':<{name_width}}" + "".join(f"{build:>10}" for build in builds) + "  Result")
    missed = 0
    for name in names:
        counts = [points.get(name) for points in user]
        hit = any(counts_hit for counts_hit in counts if counts_hit)
        missed += 0 if hit else 1
        cells = "".join(f"{'-' if count is None else count:>10}" for count in counts)
        print(f"{name:<{name_width}}{cells}  {'hit' if hit else 'NOT HIT'}")
    if not names:
        print("coverage: no cover points in the data")
        return 1
    print(f"coverage points: {len(names) - missed} of {len(names)} hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
