#!/usr/bin/env python3
# ============================================================================
# report.py : coverage figures of the RTL against the targets
# ============================================================================
"""Read a merged coverage file written by verilator_coverage and report the
line and branch figures of the synthesizable RTL per unit, the cover points
of the testbench, the test results and the exclusions, with PASS or FAIL.
"""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
KNOWN = Path(__file__).resolve().parents[1] / "known_issues.txt"

# Verilator gives an if without else, and a conditional operator, branch
# points of their own, but the arms of an if-else chain and the items of a
# case are line points named by their keyword. Every one of these is a
# branch; a plain statement block counts for lines only.
BRANCH_COMMENTS = {"if", "else", "elsif", "case"}


def read_points(path):
    points = []
    if not path.exists():
        sys.exit(f"report: no coverage file {path}\ncoverage: FAIL")
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            sys.exit(f"report: {path}:{number}: unparsed line\ncoverage: FAIL")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def file_list(path, root):
    files = []
    for raw in (root / path).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if line.startswith("-f "):
            files += file_list(line[3:].strip(), root)
        elif line and not line.startswith(("+", "-")):
            files.append(line)
    return files


def read_table(path, columns):
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("\t") if field.strip()]
        if len(fields) != columns:
            sys.exit(f"report: {path}:{number}: expected {columns} tab-separated fields")
        rows.append((number, fields))
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", type=Path, help="merged coverage file")
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[2])
    parser.add_argument("--rtl", default="rtl/hsm.f")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--cover-points", type=Path, required=True)
    parser.add_argument("--runs", type=Path, required=True, help="folder of the test runs")
    parser.add_argument("--missed", type=Path, help="write every missed line and branch here")
    parser.add_argument("--files", nargs="+", metavar="GLOB",
                        help="also print the figures of each design file matching a glob")
    args = parser.parse_args()
    root = args.root.resolve()
    failures = []
    misses = []

    # Design files and their units
    unit_of = {name: Path(name).parts[1] for name in file_list(args.rtl, root)}
    data = read_points(args.data)
    points = [point for point in data if point.get("f") in unit_of]
    cover = [point for point in data if point.get("t") == "covergroup"]

    # Exclusions, each matched against its file and the data again. The text
    # "first ... last" names the lines from the one matching first up to the
    # next one matching last.
    excluded = set()
    exclusions = read_table(args.exclusions, 3)
    for number, (name, text, _) in exclusions:
        where = f"{args.exclusions.name}:{number}"
        first, _, last = text.partition(" ... ")
        source = (root / name).read_text().splitlines() if (root / name).exists() else []
        found = [index for index, line in enumerate(source, 1) if first in line]
        if len(found) != 1:
            failures.append(f"exclusion {where} matches {len(found)} lines of {name}, not one")
            continue
        end = found[0]
        if last:
            ends = [index for index, line in enumerate(source, 1) if index > end and last in line]
            if not ends:
                failures.append(f"exclusion {where} finds no end line after {name}:{end}")
                continue
            end = ends[0]
        lines_here = set(range(found[0], end + 1))
        if not any(point["f"] == name and int(point["l"]) in lines_here for point in points):
            failures.append(f"exclusion {where} matches {name}:{found[0]}-{end}, which has no coverage point")
        excluded.update((name, line) for line in lines_here)

    # Lines and branches, merged over instances and builds
    lines = defaultdict(int)
    branches = defaultdict(int)
    for point in points:
        location = (point["f"], int(point["l"]))
        if location in excluded:
            continue
        if point["t"] in ("line", "branch"):
            for line in span_lines(point.get("S", "")):
                lines[(point["f"], line)] = max(lines[(point["f"], line)], point["count"])
        if point["t"] == "branch" or (point["t"] == "line" and point.get("o") in BRANCH_COMMENTS):
            key = (point["f"], location[1], point.get("n", ""), point.get("o", ""))
            branches[key] = max(branches[key], point["count"])

    figures = defaultdict(lambda: [0, 0, 0, 0])
    file_figures = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        for table, key in ((figures, unit_of[name]), (file_figures, name)):
            table[key][0] += count > 0
            table[key][1] += 1
    for (name, *_), count in branches.items():
        for table, key in ((figures, unit_of[name]), (file_figures, name)):
            table[key][2] += count > 0
            table[key][3] += 1

    print(f"{'Unit':12} {'Lines':<23} {'Branches':<23}")
    total = [0, 0, 0, 0]
    for unit in sorted(figures):
        row = figures[unit]
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:12} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):6.1f}%   "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):6.1f}%")
        if percent(row[0], row[1]) < TARGET or percent(row[2], row[3]) < TARGET:
            misses.append(f"unit {unit} below {TARGET:.0f}%")
    print(f"{'total':12} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):6.1f}%   "
          f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):6.1f}%")
    if not total[1]:
        failures.append("no line of the design in the coverage data")
    elif percent(total[0], total[1]) < TARGET or percent(total[2], total[3]) < TARGET:
        misses.append(f"total below {TARGET:.0f}%")
    missing_units = sorted(set(unit_of.values()) - set(figures))
    if missing_units:
        print(f"units without coverage points: {', '.join(missing_units)}")
    print(f"exclusions: {len(exclusions)} listed, {len(excluded)} lines left out")

    # Figures per file, for the files asked for
    if args.files:
        chosen = [name for name in unit_of if any(fnmatch.fnmatch(name, glob) for glob in args.files)]
        if not chosen:
            failures.append(f"no design file matches {' '.join(args.files)}")
        width = max([len(name) for name in chosen] + [4])
        print(f"{'File':{width}} {'Lines':<23} {'Branches':<23}")
        for name in sorted(chosen):
            row = file_figures[name]
            if not row[1]:
                print(f"{name:{width}} no coverage points")
                continue
            print(f"{name:{width}} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):6.1f}%   "
                  f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):6.1f}%")

    if args.missed:
        with open(args.missed, "w") as out:
            for (name, line), count in sorted(lines.items()):
                if not count:
                    out.write(f"line    {name}:{line}\n")
            for (name, line, column, comment), count in sorted(branches.items()):
                if not count:
                    out.write(f"branch  {name}:{line}:{column} {comment}\n")

    # Cover points: every bin of every planned coverpoint, and no unplanned one
    bins = defaultdict(dict)
    for point in cover:
        # A covergroup declared in a class is named __vlAnonCG_<name>
        name = point["h"].rsplit(".", 1)[0].removeprefix("__vlAnonCG_")
        bins[name][point["bin"]] = bins[name].get(point["bin"], 0) + point["count"]
    planned = [fields[0] for _, fields in read_table(args.cover_points, 1)]
    hit_bins = all_bins = 0
    for name in planned:
        if name not in bins:
            failures.append(f"cover point {name} absent from the data")
            continue
        missed = sorted(bin_ for bin_, count in bins[name].items() if not count)
        hit_bins += len(bins[name]) - len(missed)
        all_bins += len(bins[name])
        note = f"  not hit: {' '.join(missed)}" if missed else ""
        print(f"cover {name:36} {len(bins[name]) - len(missed):>3}/{len(bins[name]):<3}{note}")
        if missed:
            misses.append(f"cover point {name} has bins not hit")
    for name in sorted(set(bins) - set(planned)):
        failures.append(f"cover point {name} is in the data but not in {args.cover_points.name}")
    print(f"cover points: {hit_bins}/{all_bins} bins hit in {len(planned)} planned points")

    # Test results, and a coverage file from every run
    summary_file = args.runs / "summary.txt"
    summary = summary_file.read_text().strip() if summary_file.exists() else ""
    match = re.fullmatch(r"(\d+) passed, (\d+) failed", summary)
    if not match:
        failures.append(f"no test summary in {summary_file}")
    else:
        print(f"tests: {summary}")
        if int(match.group(2)) or not int(match.group(1)):
            failures.append("tests failed")
    # A failed run is judged by the runner, a passed one must leave its data
    for run in sorted(path for path in args.runs.iterdir() if path.is_dir()):
        log = run / "sim.log"
        passed = log.exists() and "TEST PASSED" in log.read_text(errors="replace").splitlines()
        if passed and not (run / "coverage.dat").exists():
            failures.append(f"test {run.name} passed but wrote no coverage file")

    # A missed target fails unless it is a listed known issue; a run that
    # could not be judged always fails
    for failure in failures:
        print(f"FAIL: {failure}")
    known = KNOWN.exists() and any(
        line.split("\t")[0] == "make coverage" for line in KNOWN.read_text().splitlines())
    for miss in misses:
        print(f"MISSED: {miss}" + (" (known issue)" if known else ""))
    if failures or (misses and not known):
        print("coverage: FAIL")
        return 1
    print("coverage: " + ("PASS, missed targets listed as known issues" if misses else "PASS"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
