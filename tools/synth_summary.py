#!/usr/bin/env python3
"""Table of worst setup slack, cell count and area from the synthesis logs.

Usage: synth_summary.py SYNTH_DIR [RUN[:BASE] ...]. The runs named after the folder are
printed apart, for information, and do not set the exit code. Failing endpoints of the whole
engine are listed by unit, and those of a named run only where they pass in BASE.
"""

import pathlib
import re
import sys

SLACK = re.compile(r"^worst slack (-?[0-9.]+)", re.M)
CELLS = re.compile(r"\[FLOW-040\] ([0-9,]+) cells, ([0-9,]+) of them registers, area ([0-9.,]+)")
ESTIMATE = re.compile(r"\[FLOW-040\].*clock of [0-9]+ ps is (met|missed) (?:with|by) ([0-9]+) ps")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$", re.M)
PIN = re.compile(r"(?:\$_\w+)?/(?:CLK|D|QN?)$")
UNIT = re.compile(r"^(u_\w+)[./](.*)$")


def split_pin(pin):
    """Unit and the rest of a pin name, alike in kept and flattened netlists."""
    match = UNIT.match(PIN.sub("", pin))
    return (match.group(1), match.group(2)) if match else ("top", PIN.sub("", pin))


def failing_ends(log):
    """Failing endpoints of a log as {(unit, name): (slack, (unit, name) of the start)}."""
    return {split_pin(end): (float(slack), split_pin(start))
            for end, slack, start in ENDPOINT.findall(log.read_text())}


def print_ends(title, ends):
    """One line a unit: its worst failing endpoint, their count and those from elsewhere."""
    units = {}
    for end, (slack, start) in ends.items():
        entry = units.setdefault(end[0], {"count": 0, "crossing": 0, "worst": None})
        entry["count"] += 1
        entry["crossing"] += start[0] != end[0]
        if entry["worst"] is None or slack < entry["worst"][0]:
            entry["worst"] = (slack, start, end)
    print(f"\n{title}")
    if not units:
        print("  none")
    for unit, entry in sorted(units.items(), key=lambda item: item[1]["worst"][0]):
        slack, start, end = entry["worst"]
        print(f"  {unit:<8} {slack:8.0f} ps  {entry['count']:5d} ends, {entry['crossing']:3d} from"
              f" another unit or a port  worst {'/'.join(start)} -> {'/'.join(end)}")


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
    folder = pathlib.Path(sys.argv[1])
    information = dict((arg.split(":") + [""])[:2] for arg in sys.argv[2:])
    rows, info_rows, lists = [], [], []
    failed = False
    for log in sorted(folder.glob("*/synth.log")):
        name = log.parent.name
        row, missed = read_run(log)
        if name in information:
            info_rows.append(row)
        else:
            rows.append(row)
            failed |= missed
        if not name.startswith("bzf_top") or not missed:
            continue
        ends = failing_ends(log)
        base = folder / information.get(name, "") / "synth.log"
        if not ends or (information.get(name) and not base.is_file()):
            print(f"{name}: no list of failing endpoints to compare")
            failed = True
            continue
        if information.get(name):
            base_ends = failing_ends(base)
            ends = {end: value for end, value in ends.items() if end not in base_ends}
            lists.append((f"{name}, failing only there (not in {base.parent.name}):", ends))
        else:
            lists.append((f"{name}, failing endpoints:", ends))
    if rows:
        print_table(rows)
    if info_rows:
        print("\nFor information only, not counted in the result:")
        print_table(info_rows)
    for title, ends in sorted(lists, key=lambda item: "only there" in item[0]):
        print_ends(title, ends)
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
