#!/usr/bin/env python3
# ============================================================================
# pnr_table.py : layout table from the router and timing reports
# ============================================================================
"""Print cells, area, timing by corner, routed nets and DRC count of layouts.

Reads, for each layout NAME under the work folder, the report that the
layout hook writes (6_layout.rpt) and the DRC report of detailed routing
(5_route_drc.rpt). A missing report, a missing section or a line that does
not parse fails the layout, and the script exits 1 if any layout failed or
missed a check.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    """A report is missing, incomplete or unreadable."""


def sections(text, path):
    """Split a report into the head and its '== title' sections."""
    parts = {"head": []}
    current = "head"
    for line in text.splitlines():
        if line.startswith("== "):
            current = line[3:].strip()
            if current in parts:
                raise ReportError(f"{path}: section '{current}' appears twice")
            parts[current] = []
        else:
            parts[current].append(line)
    return parts


def endpoint_slacks(lines, path, title):
    """Return the slacks of a report_checks -format end listing.

    The listing holds one table for each path group, each with a group line,
    two header lines, a rule and one line an endpoint.
    """
    slacks = []
    tables = 0
    rows = False
    for line in lines:
        text = line.strip()
        if not text:
            continue
        if text == "No paths found.":
            if tables:
                raise ReportError(f"{path}: {title}: 'No paths found.' beside a table")
            return slacks
        if re.match(r"^(max|min)_delay/(setup|hold) group \S+$", text):
            tables += 1
            rows = False
            continue
        if text.startswith("Required") or text.startswith("Endpoint"):
            continue
        if set(text) <= set("-"):
            rows = True
            continue
        if not rows:
            raise ReportError(f"{path}: {title}: unexpected line '{text}'")
        match = re.match(r"^(\S+)(?: \(\S+\))?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)"
                         r" \((MET|VIOLATED)\)$", text)
        if not match:
            raise ReportError(f"{path}: {title}: cannot parse '{text}'")
        slacks.append(float(match.group(4)))
    if not tables:
        raise ReportError(f"{path}: {title}: no endpoint table")
    return slacks


def read_layout_report(path):
    """Return the figures of 6_layout.rpt as a dictionary."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    parts = sections(path.read_text(), path)
    figures = {}

    head = "\n".join(parts["head"])
    cells = re.search(r"^cells (\d+)$", head, re.M)
    area = re.search(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", head, re.M)
    if not cells or not area:
        raise ReportError(f"{path}: cell count or design area line missing")
    figures["cells"] = int(cells.group(1))
    figures["area"] = float(area.group(1))
    figures["utilization"] = float(area.group(2))

    for corner in CORNERS:
        for check in CHECKS:
            worst_title = f"{corner} {check} worst"
            failing_title = f"{corner} {check} failing"
            for title in (worst_title, failing_title):
                if title not in parts:
                    raise ReportError(f"{path}: section '{title}' missing")
            worst = endpoint_slacks(parts[worst_title], path, worst_title)
            failing = endpoint_slacks(parts[failing_title], path, failing_title)
            if not worst:
                raise ReportError(f"{path}: {worst_title}: no path timed")
            figures[f"{corner} {check} wns"] = min(worst)
            figures[f"{corner} {check} tns"] = sum(s for s in failing if s < 0)

    if "nets" not in parts:
        raise ReportError(f"{path}: section 'nets' missing")
    nets = "\n".join(parts["nets"])
    signal = re.search(r"^signal nets (\d+)$", nets, re.M)
    routed = re.search(r"^routed nets (\d+)$", nets, re.M)
    if not signal or not routed:
        raise ReportError(f"{path}: net counts missing")
    figures["signal nets"] = int(signal.group(1))
    figures["routed nets"] = int(routed.group(1))
    return figures


def drc_count(path):
    """Return the number of violations in a detailed-route DRC report."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line and not line[0].isspace() and not line.startswith("  "):
            raise ReportError(f"{path}: cannot parse '{line}'")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="work folder of the layouts")
    parser.add_argument("layouts", nargs="+")
    args = parser.parse_args()

    header = ["Layout", "Cells", "Area um2", "Util %"]
    for corner in CORNERS:
        for check in CHECKS:
            header += [f"{corner} {check} WNS", f"{corner} {check} TNS"]
    header += ["Routed nets", "DRC", "Result"]

    rows = []
    failed = False
    for name in args.layouts:
        reports = args.folder / name / "reports" / "asap7" / name / "base"
        try:
            figures = read_layout_report(reports / "6_layout.rpt")
            drc = drc_count(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"{name}: {error}", file=sys.stderr)
            rows.append([name] + ["-"] * (len(header) - 2) + ["no report"])
            failed = True
            continue

        row = [name, str(figures["cells"]), f"{figures['area']:.0f}",
               f"{figures['utilization']:.0f}"]
        clean = True
        for corner in CORNERS:
            for check in CHECKS:
                wns = figures[f"{corner} {check} wns"]
                tns = figures[f"{corner} {check} tns"]
                row += [f"{wns:+.0f}", f"{tns:.0f}"]
                clean = clean and wns >= 0
        routed = f"{figures['routed nets']}/{figures['signal nets']}"
        clean = clean and figures["routed nets"] == figures["signal nets"] and drc == 0
        row += [routed, str(drc), "clean" if clean else "missed"]
        failed = failed or not clean
        rows.append(row)

    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
