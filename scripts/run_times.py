#!/usr/bin/env python3
"""List the wall and processor seconds that each run of .ci/run recorded, longest first."""

import argparse
import pathlib
import sys

# Where each kind of run keeps its time file, and the run name made from the path
PLACES = [
    ("test/*/time", lambda path: path.parent.name),
    ("coverage/run/*/time", lambda path: f"cov-{path.parent.name}"),
    ("coverage/model/*/time", lambda path: f"coverage model {path.parent.name}"),
    ("mutants/*/time", lambda path: f"mutant-{path.parent.name}"),
    ("formal/*.time", lambda path: f"formal-{path.stem}"),
    ("ci/*.time", lambda path: f"check-{path.stem}"),
]


def read_times(build):
    rows = []
    for pattern, name in PLACES:
        for path in sorted(build.glob(pattern)):
            fields = path.read_text().split()
            if len(fields) != 2:
                rows.append((name(path), None, None))
                continue
            rows.append((name(path), int(fields[0]), int(fields[1])))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=pathlib.Path)
    parser.add_argument("--top", type=int, default=0, help="list only the N longest runs")
    args = parser.parse_args()

    rows = read_times(args.build)
    broken = [name for name, wall, _ in rows if wall is None]
    timed = sorted((row for row in rows if row[1] is not None), key=lambda row: -row[2])
    total = sum(cpu for _, _, cpu in timed)
    print(f"{'run':48} {'wall s':>7} {'cpu s':>7} {'share':>6}")
    for name, wall, cpu in timed[: args.top or None]:
        print(f"{name:48} {wall:7d} {cpu:7d} {100 * cpu / max(total, 1):5.1f}%")
    for name in broken:
        print(f"{name:48} unreadable time file")
    print(f"{len(timed)} runs, {total} s of processor time")
    return 1 if broken or not timed else 0


if __name__ == "__main__":
    sys.exit(main())
