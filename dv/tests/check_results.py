#!/usr/bin/env python3
"""Judge the cocotb results of the suites that make test ran."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def read_known_failures(path, known):
    if not path.exists():
        return
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if "::" not in parts[0] or len(parts) < 2:
            sys.exit(f"{path}:{number}: expected 'suite::test_name  reason', got: {text}")
        known[parts[0]] = parts[1].strip()


def read_suite(suite, folder):
    """Return a list of (name, outcome, detail) and a list of problems of the suite as a whole."""
    cases = []
    problems = []

    status_file = folder / "exit_status"
    status = None
    if status_file.exists():
        text = status_file.read_text().strip()
        status = int(text) if text.lstrip("-").isdigit() else None
        if status is None:
            problems.append(f"exit status unreadable: {text!r}")
    else:
        problems.append("the suite did not run (no exit status)")

    results = folder / "results.xml"
    if not results.exists():
        if status == 124:
            problems.append("timed out before writing results.xml")
        else:
            problems.append(f"results.xml missing (exit status {status}); see {folder / 'sim.log'}")
        return cases, problems

    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError as error:
        problems.append(f"results.xml unreadable: {error}")
        return cases, problems

    for case in root.iter("testcase"):
        name = case.get("name", "?")
        module = case.get("classname", "")
        failure = case.find("failure")
        error = case.find("error")
        skipped = case.find("skipped")
        if failure is not None:
            outcome, detail = "failed", failure.get("message", "")
        elif error is not None:
            outcome, detail = "error", error.get("message", "")
        elif skipped is not None:
            outcome, detail = "skipped", skipped.get("message", "")
        else:
            outcome, detail = "passed", ""
        cases.append((module, name, outcome, detail))

    if not cases:
        problems.append("results.xml holds no test")
    if status not in (0, None) and all(outcome == "passed" for _, _, outcome, _ in cases):
        problems.append(f"every test passed but the simulator exited with status {status}")
    return cases, problems


def read_wall(folder):
    path = folder / "wall_s"
    text = path.read_text().strip() if path.exists() else ""
    return int(text) if text.isdigit() else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--results", required=True, type=Path, help="folder of suite folders")
    parser.add_argument("--known-failures", required=True, type=Path, action="append",
                        help="list of known failures, given once per file")
    parser.add_argument("--filtered", action="store_true",
                        help="a test filter was in effect, so a shard may hold none of its tests")
    parser.add_argument("suites", nargs="+")
    args = parser.parse_args()

    known = {}
    for path in args.known_failures:
        read_known_failures(path, known)
    passed = failed = known_failed = 0
    unexpected_passes = []
    lines = []
    walls = []

    for suite in args.suites:
        folder = args.results / suite
        shards = sorted(path for path in folder.iterdir() if (path / "shard").exists()) \
            if folder.is_dir() else []
        if shards:
            # a sharded suite runs one simulation per module, each in a folder of its own
            cases, problems = [], []
            walls += [(read_wall(shard), f"{suite}/{shard.name}") for shard in shards]
            for shard in shards:
                shard_cases, shard_problems = read_suite(suite, shard)
                cases += shard_cases
                problems += [f"{shard.name}: {problem}" for problem in shard_problems]
            # under a test filter a shard may hold none of the chosen tests
            if args.filtered and cases:
                problems = [problem for problem in problems
                            if not problem.endswith("results.xml holds no test")]
        else:
            cases, problems = read_suite(suite, folder)
            walls.append((read_wall(folder), f"{suite}/all"))
        for problem in problems:
            failed += 1
            lines.append(f"FAIL   {suite}: {problem}")
        for module, name, outcome, detail in cases:
            keys = (f"{suite}::{name}", f"{suite}::{module}.{name}")
            reason = next((known[key] for key in keys if key in known), None)
            label = f"{suite}::{module}.{name}"
            if outcome == "passed":
                passed += 1
                if reason is not None:
                    unexpected_passes.append(label)
            elif reason is not None:
                known_failed += 1
                lines.append(f"KNOWN  {label} {outcome} ({reason})")
            else:
                failed += 1
                summary = detail.splitlines()[0][:160] if detail else ""
                lines.append(f"FAIL   {label} {outcome}: {summary}")

    for line in lines:
        print(line)
    for label in unexpected_passes:
        print(f"PASS   {label} is listed as a known failure and passed; take it off the list")

    # the order of TEST_FIRST in the Makefile comes from these
    timed = sorted((wall, name) for wall, name in walls if wall is not None)[::-1]
    if timed:
        print("longest shards: " + ", ".join(f"{name} {wall} s" for wall, name in timed[:8]))

    total = passed + failed + known_failed
    if total == 0:
        print("no test ran")
        failed += 1
    if known_failed:
        print(f"{known_failed} of the failures are known failures")
    print(f"{passed} passed, {failed + known_failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
