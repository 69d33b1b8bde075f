#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import pathlib
import sys
import xml.etree.ElementTree as ET

from collect_results import read_known


def parse_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        if not line.startswith("C '") or line.rfind("'") < 3:
            raise ValueError(f"{path}:{number}: unreadable coverage line")
        key, _, count = line[3:].rpartition("'")
        fields = {}
        for item in key.split("\x01"):
            if item:
                name, _, value = item.partition("\x02")
                fields[name] = value
        yield fields, int(count)


def span_lines(fields):
    """Source lines that one point stands for."""
    text = fields.get("S")
    if not text:
        return [int(fields["l"])]
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, root):
    """Map each excluded file to its excluded lines.

    A row is 'file | text | reason' for one line, or 'file | text -> end text | reason'
    for the lines from the one holding text to the next one holding end text. The
    text must be found exactly once, so that a row never drifts onto other code.
    """
    excluded = collections.defaultdict(set)
    problems = []
    for number, row in enumerate(path.read_text().splitlines(), 1):
        row = row.strip()
        if not row or row.startswith("#"):
            continue
        parts = [part.strip() for part in row.split(" | ")]
        if len(parts) != 3 or not all(parts):
            problems.append(f"{path.name}:{number}: expected 'file | text | reason'")
            continue
        name, text, _ = parts
        first_text, _, end_text = (part.strip() for part in text.partition(" -> "))
        source = root / name
        if not source.exists():
            problems.append(f"{path.name}:{number}: {name} does not exist")
            continue
        lines = source.read_text().splitlines()
        hits = [index for index, line in enumerate(lines, 1) if first_text in line]
        if len(hits) != 1:
            problems.append(f"{path.name}:{number}: '{first_text}' found {len(hits)} times in {name}")
            continue
        last = hits[0]
        if end_text:
            ends = [index for index in range(hits[0], len(lines) + 1) if end_text in lines[index - 1]]
            if not ends:
                problems.append(f"{path.name}:{number}: no '{end_text}' after line {hits[0]} of {name}")
                continue
            last = ends[0]
        excluded[str(source.resolve())].update(range(hits[0], last + 1))
    return excluded, problems


class FileCoverage:

    def __init__(self):
        self.lines = {}        # line -> hit
        self.branches = {}     # (line, column, kind) -> hit
        self.excluded_lines = set()
        self.excluded_branches = set()

    def add(self, fields, count, excluded):
        lines = span_lines(fields)
        kind = fields.get("t")
        branch = kind == "branch" or (kind == "line" and fields.get("o") == "case")
        if kind not in ("line", "branch"):
            return
        if set(lines) & excluded:
            if branch:
                self.excluded_branches.add((int(fields["l"]), int(fields.get("n", 0)), fields.get("o", "")))
            if kind == "line":
                self.excluded_lines.update(lines)
            return
        if kind == "line":
            for line in lines:
                self.lines[line] = self.lines.get(line, False) or count > 0
        if branch:
            key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            self.branches[key] = self.branches.get(key, False) or count > 0


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_cocotb_points(paths):
    """Sum the bins of every cocotb-coverage point over the runs' XML exports."""
    bins = collections.OrderedDict()
    for path in paths:
        for element in ET.parse(path).getroot().iter():
            if "bin" in element.attrib and "hits" in element.attrib:
                point = element.get("abs_name").rpartition(".")[0]
                key = (point, element.get("bin"))
                bins[key] = bins.get(key, 0) + int(element.get("hits"))
    return bins


def cover_id(point, label):
    """Names a bin or cover property as in the known-failures list: cover::<point>:<bin>, no spaces."""
    return f"cover::{point}:{''.join(label.split()) if '(' in label else '_'.join(label.split())}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", type=pathlib.Path, help="merged Verilator coverage file")
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--runs", type=pathlib.Path, required=True, help="folder of the run folders")
    parser.add_argument("--expect", nargs="+", required=True, help="run folders that must have data")
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--skip", nargs="*", default=[], help="RTL paths left out, as globs")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--known", type=pathlib.Path, help="known failures, for cover points never hit")
    args = parser.parse_args()

    root = args.root.resolve()
    rtl = root / "rtl"
    failures = []

    # RUN DATA
    for run in args.expect:
        if not (args.runs / run / "coverage.dat").exists():
            failures.append(f"{run}: no coverage data")
    if not args.merged.exists():
        print(f"FAIL  {args.merged} missing")
        return 1

    excluded, problems = read_exclusions(args.exclusions, root)
    failures.extend(problems)

    # LINE AND BRANCH POINTS
    files = collections.defaultdict(FileCoverage)
    user = collections.defaultdict(int)
    for fields, count in parse_points(args.merged):
        source = pathlib.Path(fields.get("f", "")).resolve()
        if rtl not in source.parents:
            continue
        name = str(source.relative_to(root))
        if any(fnmatch.fnmatch(name, pattern) for pattern in args.skip):
            continue
        if fields.get("t") == "user":
            user[(name, fields.get("o") or f"line {fields.get('l')}")] += count
            continue
        files[name].add(fields, count, excluded.get(str(source), set()))

    if not files:
        failures.append("no RTL coverage points found")

    print(f"{'file':44} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    low = []
    for name in sorted(files):
        item = files[name]
        line_hit = sum(item.lines.values())
        branch_hit = sum(item.branches.values())
        counts = (line_hit, len(item.lines), branch_hit, len(item.branches))
        total = [a + b for a, b in zip(total, counts)]
        line_pct = percent(line_hit, len(item.lines))
        branch_pct = percent(branch_hit, len(item.branches))
        print(f"{name:44} {line_hit:5}/{len(item.lines):<5} {line_pct:5.1f}% "
              f"{branch_hit:5}/{len(item.branches):<5} {branch_pct:5.1f}%")
        if line_pct < args.target or branch_pct < args.target:
            low.append(name)
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':44} {total[0]:5}/{total[1]:<5} {line_pct:5.1f}% "
          f"{total[2]:5}/{total[3]:<5} {branch_pct:5.1f}%")
    skipped_lines = sum(len(item.excluded_lines) for item in files.values())
    skipped_branches = sum(len(item.excluded_branches) for item in files.values())
    print(f"excluded by {args.exclusions.name}: {skipped_lines} lines and {skipped_branches} branches")

    # UNCOVERED CODE
    # Verilator never counts an if arm or case item whose body is a return statement,
    # so such points are marked and left counted as misses.
    for name in sorted(files):
        item = files[name]
        lines = sorted(line for line, hit in item.lines.items() if not hit)
        branches = sorted((line, kind) for (line, _, kind), hit in item.branches.items() if not hit)
        if not lines and not branches:
            continue
        text = (root / name).read_text().splitlines()
        marked = [f"{line}:{kind}" + ("(return)" if returns(text, line) else "")
                  for line, kind in branches]
        print(f"{'below' if name in low else 'under'} 100%: {name}")
        if lines:
            print(f"  lines never run: {compact(lines)}")
        if branches:
            print(f"  branches never taken: {' '.join(marked)}")

    # SYSTEMVERILOG COVER PROPERTIES
    known = read_known(args.known)
    misses = []
    print(f"cover properties: {sum(1 for hits in user.values() if hits)} of {len(user)} hit")
    for (name, label), hits in sorted(user.items()):
        print(f"  {'hit ' if hits else 'MISS'} {name} {label} ({hits})")
        if not hits:
            misses.append(cover_id(name, label))
    if not user:
        failures.append("no cover property found in the merged data")

    # COCOTB COVER POINTS
    exports = sorted(args.runs.glob("*/coverage.xml"))
    if not exports:
        failures.append("no run exported cocotb cover points")
    else:
        bins = read_cocotb_points(exports)
        points = collections.OrderedDict()
        for (point, value), hits in bins.items():
            points.setdefault(point, []).append((value, hits))
        print(f"cocotb cover points from {len(exports)} runs:")
        for point, values in points.items():
            hit = sum(1 for _, hits in values if hits)
            missed = " ".join(value for value, hits in values if not hits)
            print(f"  {point:36} {hit:3} of {len(values):<3} bins" + (f", never: {missed}" if missed else ""))
            misses.extend(cover_id(point, value) for value, hits in values if not hits)

    # Every bin and property is hit, or waits in the known-failures list with its reason
    for miss in misses:
        if known.get(miss):
            print(f"known {miss}: {known[miss]}")
        else:
            failures.append(f"{miss} never hit")

    # VERDICT
    if line_pct < args.target:
        failures.append(f"line coverage {line_pct:.1f}% is below {args.target:.0f}%")
    if branch_pct < args.target:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {args.target:.0f}%")
    for failure in failures:
        print(f"FAIL  {failure}")
    if not failures:
        print("coverage: pass")
    return 1 if failures else 0


def returns(text, line):
    """Whether the arm starting on this line is a bare return statement."""
    body = text[line - 1] if 0 < line <= len(text) else ""
    if ":" in body and "?" not in body:
        body = body.split(":", 1)[1]
    body = body.strip()
    if body.startswith(("if", "end else if", "else if")) and line < len(text):
        body = text[line].strip()
    return body.startswith("return")


def compact(lines):
    """Write a sorted list of line numbers as ranges."""
    ranges = []
    for line in lines:
        if ranges and line == ranges[-1][1] + 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return " ".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


if __name__ == "__main__":
    sys.exit(main())
