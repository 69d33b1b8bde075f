#!/usr/bin/env python3
"""Table of worst setup slack, cell count and area from the synthesis logs.

Usage: synth_summary.py SYNTH_DIR [RUN ...]. The runs named after the folder are printed
apart, for information, and do not set the exit code.
"""

import pathlib
import re
import sys

SLACK = re.compile(r"^worst slack (-?[0-9.]+)", re.M)
CELLS = re.compile(r"\[FLOW-040\] ([0-9,]+) cells, ([0-9,]+) of them registers, area ([0-9.,]+)")
ESTIMATE = re.compile(r"\[FLOW-040\].*clock of [0-9]+ ps is (met|missed) (?:with|by) ([0-9]+) ps")


def read_run(log):
    """Row of one run and whether it misses a figure or its target."""
    text = log.read_text()
    slack = SLACK.search(text)
    cells = CELLS.search(text)
    if not slack or not cells:
        return (log.parent.name, "no result", "", "", ""), True
    estimate = ESTIMATE.search(text)
    layout = "no estimate"
    failed = not estimate
    if estimate:
        missed = estimate.group(1) == "missed"
        layout = f"{'-' if missed else ''}{estimate.group(2)}"
        failed |= missed
    failed |= float(slack.group(1)) < 0
    row = (log.parent.name, f"{float(slack.group(1)):.0f} ps", f"{layout} ps",
           cells.group(1), cells.group(3))
    return row, failed


def print_table(rows):
    width = max(len(r[0]) for r in rows)
    print(f"{'run':<{width}}  {'netlist slack':>13}  {'layout estimate':>15}  {'cells':>10}"
          f"  {'area um2':>10}")
    for name, slack, layout, cells, area in rows:
        print(f"{name:<{width}}  {slack:>13}  {layout:>15}  {cells:>10}  {area:>10}")


def main():
    information = set(sys.argv[2:])
    rows, info_rows = [], []
    failed = False
    for log in sorted(pathlib.Path(sys.argv[1]).glob("*/synth.log")):
        row, missed = read_run(log)
        if log.parent.name in information:
            info_rows.append(row)
        else:
            rows.append(row)
            failed |= missed
    if rows:
        print_table(rows)
    if info_rows:
        print("\nFor information only, not counted in the result:")
        print_table(info_rows)
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
