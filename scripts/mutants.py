#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run each against its test.

The faults are deliberate test bugs. Each is applied to a copy of the
repository under build/mutants, never to the design itself.
"""

import argparse
import concurrent.futures
import os
import csv
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ *([A-Za-z0-9_']+)", r"- \1"),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|_req|gnt|done|abort|enable|busy|idle|last|first|pending|"
    r"count|ptr|head|tail|flip|strobe|grant|stall|full|empty|rst_ni|fire|active"
)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|"
                  r"typedef|assert|[A-Za-z_]+:\s*assert|\)|\(|begin|end\b|else\s*$|always|"
                  r"for \(genvar)")


def units():
    return sorted(p.name for p in (ROOT / "rtl").iterdir()
                  if p.is_dir() and p.name not in ("pkg", "include", "lint", "common", "top"))


def candidate_lines(unit):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        if "generated" in path.read_text().splitlines()[0].lower():
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if not text.strip() or SKIP.match(text) or "BZF_" in text:
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            rows.append((path.relative_to(ROOT).as_posix(), number, kind))
    return rows


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, code, count=1)
        if count and new != code:
            return new + ("//" + comment if comment else "")
    return None


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-128-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    seed_file = ROOT / "build" / "mutants" / "random_source"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


HEADER = ("# Deliberate test bugs: one-line RTL faults, each applied only to a copy of the "
          "repository by scripts/mutants.py and run against the named test.\n")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    # Numbers of rows that left the table are never given again.
    next_id = max([int(row["id"][1:]) for row in rows] + [args.first_id - 1]) + 1
    for unit in args.units:
        pool = [c for c in candidate_lines(unit) if (c[0], str(c[1])) not in taken]
        for kind, count in (("control", args.control), ("data", args.data)):
            keys = [f"{f}:{n}" for f, n, k in pool if k == kind]
            for key in shuf(keys, count, f"{args.seed}-{unit}-{kind}"):
                file_name, number = key.rsplit(":", 1)
                old = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
                rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind,
                             "file": file_name, "line": number, "old": old.strip(),
                             "new": mutate(old).strip(), "test": args.test or f"unit-{unit}-small"})
                next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def split_test(test):
    """A test column names a run, and may name one test function of it after '::'."""
    run_name, _, function = test.partition("::")
    return run_name, function


def locate(row, root=ROOT):
    """Find the row's line: at its number, else by its text in its file, else by its text
    in another file of its unit folder (a split file). Where the text stands more than once
    in a file, the place nearest the recorded number is taken. Returns (file, index) or None."""
    def places_in(relative):
        path = root / relative
        if not path.exists():
            return []
        return [(relative, n) for n, text in enumerate(path.read_text().splitlines())
                if text.strip() == row["old"]]

    index = int(row["line"]) - 1
    places = places_in(row["file"])
    if (row["file"], index) in places:
        return row["file"], index
    if not places:
        folder = (root / row["file"]).parent
        for other in sorted(folder.glob("*.sv")):
            places += places_in(other.relative_to(root).as_posix())
    if len({file_name for file_name, _ in places}) != 1:
        return None
    distances = sorted((abs(n - index), (file_name, n)) for file_name, n in places)
    if len(distances) > 1 and distances[0][0] == distances[1][0]:
        return None
    return distances[0][1]


def copy_tree(copy):
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts", "tools", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / item)


def test_outcome(run_dir, function):
    """Outcome of the catching test in a finished run folder."""
    rc = (run_dir / "rc").read_text().strip() if (run_dir / "rc").exists() else "missing"
    if rc == "124":
        return "timed out"
    if not (run_dir / "results.xml").exists():
        log = (run_dir / "sim.log").read_text() if (run_dir / "sim.log").exists() else ""
        return "does not build" if "rror" in log else "no result"
    try:
        cases = list(ET.parse(run_dir / "results.xml").getroot().iter("testcase"))
    except ET.ParseError:
        return "no result"
    if function:
        cases = [case for case in cases if case.get("name") == function]
    if not cases:
        return "no result"
    failed = any(case.find("failure") is not None or case.find("error") is not None
                 for case in cases)
    # Exit code 1 is the simulator's own report of a failed assertion or $error.
    if rc not in ("0", "1"):
        return f"simulator exit {rc}"
    return "killed" if failed or rc == "1" else "survived"


def run_one(row, timeout):
    """Apply one fault to a fresh copy and run its test; return the outcome word."""
    copy = ROOT / "build" / "mutants" / row["id"]
    copy_tree(copy)
    place = locate(row)
    if place is None:
        outcome = "line gone"
    else:
        file_name, index = place
        target = copy / file_name
        lines = target.read_text().splitlines(keepends=True)
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        run_name, function = split_test(row["test"])
        env = dict(os.environ)
        env.pop("MAKEFLAGS", None)
        env.pop("MFLAGS", None)
        if function:
            env["COCOTB_TEST_FILTER"] = rf"\.{re.escape(function)}$"
        try:
            # The first failed assertion or $error ends the run, which is then a kill.
            subprocess.run(["make", "--no-print-directory", run_name, "SIM_ERROR_LIMIT=1"],
                           cwd=copy, env=env,
                           capture_output=True, text=True, timeout=timeout)
            outcome = test_outcome(copy / "build" / "test" / run_name, function)
        except subprocess.TimeoutExpired:
            outcome = "timed out"
        if file_name != row["file"]:
            outcome += f" (line now in {file_name})"
    (copy / "outcome").write_text(outcome + "\n")
    return outcome


def result_line(row, outcome):
    word = "PASS " if outcome.split(" (")[0] == "killed" else "FAIL "
    return f"{word} mutant {row['id']} ({row['unit']}, {row['kind']}): {outcome} by {row['test']}"


def summarize(rows, outcomes):
    counts = {}
    for row, outcome in zip(rows, outcomes):
        counts[outcome] = counts.get(outcome, 0) + 1
        print(result_line(row, outcome))
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    killed = sum(1 for outcome in outcomes if outcome.split(" (")[0] == "killed")
    print(f"{killed} passed, {len(rows) - killed} failed")
    return 0 if killed == len(rows) else 1


def selected(ids):
    rows = read_table()
    unknown = set(ids) - {row["id"] for row in rows}
    if unknown:
        sys.exit(f"not in the table: {' '.join(sorted(unknown))}")
    return [row for row in rows if not ids or row["id"] in ids]


def run(args):
    rows = selected(args.ids)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args.timeout), rows))
    return summarize(rows, outcomes)


def report(args):
    """Summary of the runs already made, one line per row; a row with no outcome fails."""
    rows = selected(args.ids)
    outcomes = []
    for row in rows:
        path = ROOT / "build" / "mutants" / row["id"] / "outcome"
        outcomes.append(path.read_text().strip() if path.exists() else "no outcome")
    return summarize(rows, outcomes)


def relocate(args):
    """Bring the file and line columns up to date where a row's line has moved."""
    rows = read_table()
    for row in rows:
        place = locate(row)
        if place is None:
            print(f"{row['id']} line gone from {row['file']}")
            continue
        file_name, index = place
        if (file_name, str(index + 1)) != (row["file"], row["line"]):
            print(f"{row['id']} {row['file']}:{row['line']} -> {file_name}:{index + 1}")
            row["file"], row["line"] = file_name, str(index + 1)
    write_table(rows)
    return 0


def source_files(unit_test, build):
    """RTL files of a unit test, packages first, with the file list's variables expanded."""
    files = [ROOT / "rtl" / "pkg" / f"bzf_cfg_{build}_pkg.sv", ROOT / "rtl" / "pkg" / "bzf_pkg.sv"]
    pending = [ROOT / "dv" / "unit" / unit_test / "sources.f"]
    while pending:
        for line in pending.pop(0).read_text().split("\n"):
            line = line.strip().replace("${BZF_ROOT}", str(ROOT))
            if line.startswith("-f "):
                pending.append(pathlib.Path(line[3:].strip()))
            elif line and "/sim/" not in line:
                files.append(pathlib.Path(line))
    return files


def stop_tree(pid):
    """Kill a process and every process below it, in whatever group each one runs."""
    children = {}
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    pending = [pid]
    tree = []
    while pending:
        tree.append(pending.pop())
        pending.extend(children.get(tree[-1], []))
    for member in tree:
        try:
            os.kill(member, signal.SIGKILL)
        except ProcessLookupError:
            pass


def same_netlists(run):
    """True when the gold and gate netlists that eqy read differ only in source locations."""
    netlists = []
    for side in ("gold", "gate"):
        path = run / f"{side}.il"
        if not path.exists():
            return False
        netlists.append([line for line in path.read_text().splitlines()
                         if not line.lstrip().startswith("attribute \\src ")])
    return netlists[0] == netlists[1]


# eqy tries the strategies on each partition in the order given.
STRATEGIES = {"abc": "[strategy abc]\nuse sby\nengine abc pdr\ndepth 10\n\n",
              "sat": "[strategy sat]\nuse sat\ndepth 10\n\n"}


def equiv(args):
    """Prove a surviving fault equivalent to the design with eqy, on the small build."""
    row = next(r for r in read_table() if r["id"] == args.id)
    unit_test = split_test(row["test"])[0].split("-")[1]
    work = ROOT / "build" / "mutants" / f"{row['id']}-{args.module}-equiv"
    if work.exists() and not args.resume:
        shutil.rmtree(work)
    (work / "gate").mkdir(parents=True, exist_ok=args.resume)
    place = locate(row)
    if place is None:
        print(f"{row['id']} line gone")
        return 1
    original = ROOT / place[0]
    index = place[1]
    lines = original.read_text().splitlines(keepends=True)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    mutated = work / "gate" / original.name
    mutated.write_text("".join(lines))
    gold = [str(f) for f in source_files(unit_test, "small")]
    if args.config:
        # A reduced configuration package keeps the datapath partitions within reach of the solver
        gold = [str(args.config.resolve()) if f.endswith("bzf_cfg_small_pkg.sv") else f for f in gold]
    gate = [str(mutated) if pathlib.Path(f) == original else f for f in gold]
    include = ROOT / "rtl" / "include"
    # Submodules the fault does not touch can stand as black boxes on both sides, whose
    # inputs are then proved equal; their elaborated names carry the instance path.
    boxes = ""
    if args.blackbox:
        boxes = "blackbox " + " ".join(f"{name}$*" for name in args.blackbox) + "\n"
    hierarchy = " --keep-hierarchy" if args.blackbox else ""
    text = (f"[gold]\nread_slang -D SYNTHESIS -I {include} {' '.join(gold)} --top {args.module}"
            f"{hierarchy}\n{boxes}prep -top {args.module}\nmemory_map\nopt_clean\n\n"
            f"[gate]\nread_slang -D SYNTHESIS -I {include} {' '.join(gate)} --top {args.module}"
            f"{hierarchy}\n{boxes}prep -top {args.module}\nmemory_map\nopt_clean\n\n"
            + "".join(STRATEGIES[name] for name in args.strategies))
    (work / "equiv.eqy").write_text(text)
    # A resumed run keeps the partitions already proved and runs only the others
    start = ["-c"] if args.resume and (work / "run").exists() else ["-f"]
    # eqy starts its solvers through make in other process groups, so a time-out stops
    # the whole process tree.
    process = subprocess.Popen(["eqy", *start, "-j", str(args.jobs), "-d", str(work / "run"),
                                str(work / "equiv.eqy")], stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, cwd=work,
                               start_new_session=True)
    try:
        log, _ = process.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        stop_tree(process.pid)
        process.communicate()
        print(f"{row['id']} not proved equivalent (eqy, {args.module}): no answer within {args.timeout} s")
        if same_netlists(work / "run"):
            print(f"{row['id']} gold and gate netlists are identical apart from source locations")
        return 1
    (work / "eqy.log").write_text(log)
    proved = process.returncode == 0 and "Successfully proved designs equivalent" in log
    print(f"{row['id']} {'proved equivalent' if proved else 'not proved equivalent'} (eqy, {args.module})")
    return 0 if proved else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+")
    draw_parser.add_argument("--control", type=int, default=1)
    draw_parser.add_argument("--data", type=int, default=1)
    draw_parser.add_argument("--seed", default="bergenia")
    draw_parser.add_argument("--test")
    draw_parser.add_argument("--first-id", type=int, default=1)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    report_parser = sub.add_parser("report")
    report_parser.add_argument("ids", nargs="*")
    sub.add_parser("relocate")
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("id")
    equiv_parser.add_argument("module")
    equiv_parser.add_argument("--timeout", type=int, default=900)
    equiv_parser.add_argument("--resume", action="store_true",
                              help="go on from the partitions of an earlier run that ran out of time")
    equiv_parser.add_argument("--config", type=pathlib.Path,
                              help="configuration package in place of the small build's")
    equiv_parser.add_argument("--jobs", type=int, default=2)
    equiv_parser.add_argument("--strategies", nargs="+", choices=sorted(STRATEGIES),
                              default=["abc", "sat"], help="eqy strategies, in the order tried")
    equiv_parser.add_argument("--blackbox", nargs="+", metavar="MODULE",
                              help="unchanged submodules kept as black boxes on both sides")
    args = parser.parse_args()
    if args.command == "equiv":
        return equiv(args)
    if args.command == "report":
        return report(args)
    if args.command == "relocate":
        return relocate(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
