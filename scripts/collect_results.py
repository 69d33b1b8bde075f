#!/usr/bin/env python3
"""Summarize the cocotb results of every simulation run into one pass/fail line."""

import argparse
import pathlib
import re
import sys
import xml.etree.ElementTree as ET


def read_known(path):
    known = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_outcomes(run_dir):
    """Yield (test name, failure reason or None) for one run folder."""
    results = run_dir / "results.xml"
    rc_file = run_dir / "rc"
    rc = rc_file.read_text().strip() if rc_file.exists() else "missing"
    if not results.exists():
        yield "*", f"no results file (simulator exit {rc})"
        return
    try:
        cases = list(ET.parse(results).getroot().iter("testcase"))
    except ET.ParseError as err:
        yield "*", f"unreadable results file ({err})"
        return
    if not cases:
        yield "*", "no test ran"
        return
    for case in cases:
        name = case.get("name", "?")
        if case.find("failure") is not None or case.find("error") is not None:
            yield name, "failed"
        elif case.find("skipped") is not None:
            yield name, "skipped"
        else:
            yield name, None
    if rc == "124":
        yield "simulator", "time-out (exit code 124)"
    elif rc != "0":
        yield "simulator", f"exit code {rc} (assertion, error or crash)"


LINE = re.compile(r"^(PASS|FAIL)\s+(check|formal|mutant|coverage)\s+(\S+?):?(?:\s+(.*))?$")


def log_outcomes(log):
    """Yield (check id, failure reason or None) from the PASS and FAIL lines of a check's log."""
    if not log.exists():
        yield f"{log.stem}::*", "no log"
        return
    found = False
    for line in log.read_text().splitlines():
        match = LINE.match(line.strip())
        if match:
            found = True
            word, kind, name, rest = match.groups()
            yield f"{kind}::{name}", None if word == "PASS" else (rest or "failed")
    if not found:
        yield f"{log.stem}::*", "no result line"


# A known failure excuses only the outcome it names, so that a check that fails another way
# fails the summary. A proof's line names its outcome (undecided or counterexample), a surviving
# mutant's line excuses only its survival, and a simulator line only the exit code of a failed
# assertion or $error.
PROOF_OUTCOMES = {"undecided": re.compile(r"UNKNOWN|TIMEOUT"),
                  "counterexample": re.compile(r"failed assertion|DONE \(FAIL")}


def excuses(test_id, known_reason, reason):
    # A line without a reason excuses nothing
    if not known_reason:
        return False
    outcome = known_reason.split(maxsplit=1)[0].rstrip(";,:")
    if outcome in PROOF_OUTCOMES:
        return bool(PROOF_OUTCOMES[outcome].search(reason))
    if test_id.startswith("mutant::"):
        return ": survived by " in reason
    if test_id.endswith("::simulator"):
        return reason.startswith("exit code 1 ")
    if test_id.startswith(("check::", "coverage::")) or test_id.endswith("::*"):
        return True
    return reason == "failed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("root", type=pathlib.Path)
    parser.add_argument("--expect", nargs="*", default=[])
    # Expected runs whose results stand in another folder, as in .ci/run, where the coverage
    # runs of the small build's top-level modules count for make test too
    parser.add_argument("--shared", nargs="*", default=[])
    parser.add_argument("--shared-root", type=pathlib.Path)
    parser.add_argument("--logs", nargs="*", type=pathlib.Path, default=[])
    parser.add_argument("--known", type=pathlib.Path)
    args = parser.parse_args()

    if args.shared and not args.shared_root:
        parser.error("--shared needs --shared-root")
    unexpected_shared = set(args.shared) - set(args.expect)
    if unexpected_shared:
        parser.error(f"shared runs not expected: {' '.join(sorted(unexpected_shared))}")

    known = read_known(args.known)
    outcomes = []
    for run in args.expect:
        root = args.shared_root if run in args.shared else args.root
        outcomes += [(f"{run}::{name}", reason) for name, reason in run_outcomes(root / run)]
    for log in args.logs:
        outcomes += list(log_outcomes(log))

    if args.shared:
        print(f"{len(args.shared)} runs read from {args.shared_root}")
    passed = failed = unexpected = 0
    for test_id, reason in outcomes:
        if reason is None and test_id in known:
            # A listed failure that passes fails the summary until its line is removed.
            failed += 1
            unexpected += 1
            print(f"FAIL  {test_id}: passes, but is listed in the known failures")
            continue
        if reason is None:
            passed += 1
            print(f"PASS  {test_id}")
            continue
        failed += 1
        if test_id in known and excuses(test_id, known[test_id], reason):
            print(f"KNOWN {test_id}: {reason} ({known[test_id]})")
        else:
            unexpected += 1
            print(f"FAIL  {test_id}: {reason}")
    if unexpected:
        print(f"{unexpected} failures are not in the known-issues list")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or (passed + failed) == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
