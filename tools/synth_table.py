#!/usr/bin/env python3
# ============================================================================
# synth_table.py : unit table of a full-size synthesis
# ============================================================================
"""Print cells, flops and worst slack of every unit of make synth.

Reads the results.txt, setup.txt and synth.log that gatesyn writes for each
unit run and multiplies the counts of one instance by the number of
instances. The slack is that of the netlist before any repair, and the
estimate that of the layout estimate in the log (wires, clock tree and
buffers).
"""

import argparse
import re
import sys
from pathlib import Path


def read_results(folder):
    """Return the key-value lines of report_results as a dictionary."""
    values = {}
    for line in (folder / "results.txt").read_text().splitlines():
        match = re.match(r"^(cells|registers|worst slack|cpu|peak memory)\s+(\S+)", line)
        if match:
            values[match.group(1)] = match.group(2)
    return values


def layout_estimate(folder):
    """Return the slack of the layout estimate (FLOW-040) in ps, or None if absent."""
    for line in (folder / "synth.log").read_text().splitlines():
        if "[FLOW-040]" in line:
            met = re.search(r"met with (\d+) ps to spare", line)
            if met:
                return int(met.group(1))
            missed = re.search(r"missed by (\d+) ps", line)
            if missed:
                return -int(missed.group(1))
    return None


def worst_endpoint(folder):
    """Return the endpoint of the worst setup path, without the cell suffix."""
    for line in (folder / "setup.txt").read_text().splitlines():
        if line.startswith("Endpoint "):
            name = line.split()[1].rstrip(",")
            return re.sub(r"\$_[A-Z0-9_]+_/D$", "", name)
    return "none"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path)
    parser.add_argument("units", nargs="+", help="module:instances")
    args = parser.parse_args()

    rows = []
    total_cells = 0
    total_flops = 0
    failed = False
    for entry in args.units:
        module, count = entry.split(":")
        count = int(count)
        folder = args.folder / module
        if not (folder / "results.txt").exists():
            rows.append((module, count, "-", "-", "-", "-", "-", "no result"))
            failed = True
            continue
        values = read_results(folder)
        cells = int(values["cells"])
        flops = int(values["registers"])
        slack = float(values["worst slack"])
        total_cells += cells * count
        total_flops += flops * count
        estimate = layout_estimate(folder)
        if estimate is None or estimate < 0:
            failed = True
        rows.append((module, count, cells * count, flops * count, f"{slack:+.0f}",
                     "-" if estimate is None else f"{estimate:+d}",
                     values.get("peak memory", "-"), worst_endpoint(folder)))

    header = ("Unit", "Instances", "Cells", "Flops", "Slack ps", "Estimate ps", "Peak MB",
              "Worst endpoint")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).ljust(width) for value, width in zip(row, widths)).rstrip())
    print(f"total cells {total_cells}, flops {total_flops}")
    if failed:
        print("a unit has no result, no layout estimate or misses the clock in the estimate")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
