#!/usr/bin/env python3
"""Apply each mutant of a joined unit to its own copy of the tree and run its test there."""

import argparse
import concurrent.futures
import os
import re
import select
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test", "state"]
ROOT = Path(__file__).resolve().parents[2]


def read_table(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"{path}: the first line must be the header {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}:{number}: expected {len(COLUMNS)} fields, got {len(fields)}")
        row = dict(zip(COLUMNS, fields))
        suite, _, test = row["test"].partition("::")
        if not suite or not test:
            sys.exit(f"{path}:{number}: {row['id']} must name one test as suite::test, not {row['test']!r}")
        rows.append(row)
    return rows


def write_table(path, rows):
    text = "\t".join(COLUMNS) + "\n"
    text += "".join("\t".join(row[column] for column in COLUMNS) + "\n" for row in rows)
    path.write_text(text)


def copy_tree(target):
    """Copy the tracked and untracked, not ignored files of the work tree."""
    listed = subprocess.run(
        ["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
        cwd=ROOT, capture_output=True, check=True,
    ).stdout.decode().split("\0")
    if target.exists():
        shutil.rmtree(target)
    for name in filter(None, listed):
        source = ROOT / name
        if source.is_file():
            destination = target / name
            destination.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, destination)


def table_commit(table):
    """The last commit of the table, whose line numbers are those of the files in that commit."""
    result = subprocess.run(["git", "log", "-1", "--format=%H", "--", str(table)],
                            cwd=ROOT, capture_output=True, text=True)
    return result.stdout.strip() or None


def follow_line(row, commit):
    """The row's line in the work tree, mapped through the changes of its file since commit.

    None when the line was changed or removed, or when the file of that commit holds other text
    on the row's line.
    """
    if not commit:
        return None
    shown = subprocess.run(["git", "show", f"{commit}:{row['file']}"],
                           cwd=ROOT, capture_output=True, text=True)
    line = int(row["line"])
    old_lines = shown.stdout.splitlines()
    if shown.returncode or line > len(old_lines) or old_lines[line - 1].strip() != row["old"]:
        return None
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", row["file"]],
                          cwd=ROOT, capture_output=True, text=True, check=True).stdout
    offset = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff, re.M):
        start = int(hunk.group(1))
        removed = int(hunk.group(2) or "1")
        added = int(hunk.group(3) or "1")
        # a hunk that removes nothing inserts after its start line
        if removed == 0:
            if start >= line:
                break
        elif start > line:
            break
        elif start + removed > line:
            return None
        offset += added - removed
    return line + offset


def apply(row, tree, commit=None):
    path = tree / row["file"]
    if not path.exists():
        return "gone"
    lines = path.read_text().splitlines(keepends=True)
    # Edits above the line move it. The row follows its line through the file's changes since the
    # table was committed, which holds where its text is on several lines, and otherwise keeps its
    # line or follows its text while that text is unique.
    index = int(row["line"]) - 1
    followed = follow_line(row, commit)
    matches = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
    if followed and followed <= len(lines) and lines[followed - 1].strip() == row["old"]:
        index = followed - 1
    elif index < len(lines) and lines[index].strip() == row["old"]:
        pass
    elif len(matches) == 1:
        index = matches[0]
    else:
        return "gone"
    row["line"] = str(index + 1)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run_test(row, tree, timeout):
    suite, _, test = row["test"].partition("::")
    module = test.rpartition(".")[0]
    command = ["make", "--no-print-directory", "test", f"SUITES={suite}", "KNOWN_FAILURES=/dev/null",
               f"TEST_TIMEOUT={timeout}", f"TEST_FILTER={test}$"]
    if module:
        command.append(f"TEST_MODULES={module}")
    # the copy's own make must not take the variables or job server of a make that called us
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    (tree / "build").mkdir(exist_ok=True)
    # wait4 gives the CPU time of the run with every process that it waited for
    with open(tree / "build" / "mutant_test.log", "w") as log:
        process = subprocess.Popen(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                                   env=environment)
        _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    row["cpu"] = usage.ru_utime + usage.ru_stime
    if process.returncode == 0:
        return "survived"
    suite_dir = tree / "build" / "test" / suite
    if module and (suite_dir / module / "shard").exists():
        suite_dir = suite_dir / module
    status_file = suite_dir / "exit_status"
    status = status_file.read_text().strip() if status_file.exists() else ""
    # a wall-clock time-out says nothing about the fault; only the cycle watchdog kills
    if status == "124":
        return "timeout"
    if not (suite_dir / "results.xml").exists():
        return "invalid"
    return "killed"


class JobSlots:
    """The job server of a calling make, whose -j then also bounds the rows run at once.

    The caller holds one slot of its own, and every further row takes a token and gives it back.
    """

    def __init__(self):
        self.own_free = True
        self.lock = threading.Lock()
        self.read_fd = self.write_fd = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth="):
                auth = word.partition("=")[2]
                try:
                    if auth.startswith("fifo:"):
                        self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
                    else:
                        read_fd, write_fd = (int(fd) for fd in auth.split(","))
                        os.fstat(read_fd)
                        os.fstat(write_fd)
                        self.read_fd, self.write_fd = read_fd, write_fd
                except (OSError, ValueError):
                    self.read_fd = self.write_fd = None

    def take(self):
        # poll, because the own slot may come free while a token is awaited
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            if self.read_fd is None:
                return None
            if select.select([self.read_fd], [], [], 1.0)[0]:
                try:
                    return os.read(self.read_fd, 1)
                except BlockingIOError:
                    pass

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif self.write_fd is not None:
            os.write(self.write_fd, token)


def run_row(row, build, timeout, slots, commit):
    token = slots.take()
    start = time.monotonic()
    row["cpu"] = 0.0
    try:
        tree = build / row["id"]
        copy_tree(tree)
        return apply(row, tree, commit) or run_test(row, tree, timeout)
    finally:
        row["seconds"] = round(time.monotonic() - start)
        slots.give(token)


def apply_only(rows, build, commit, only):
    """Apply each row to a fresh copy of its file alone and report where it applied."""
    failed = []
    moved = 0
    for row in rows:
        if only and row["id"] not in only:
            continue
        tree = build / "apply" / row["id"]
        if tree.exists():
            shutil.rmtree(tree)
        source = ROOT / row["file"]
        if source.is_file():
            (tree / row["file"]).parent.mkdir(parents=True)
            shutil.copy2(source, tree / row["file"])
        line = row["line"]
        state = apply(row, tree, commit) or "applied"
        if state == "applied" and row["line"] != line:
            moved += 1
            state = f"applied at line {row['line']}, moved from {line}"
        if state == "gone":
            failed.append(row["id"])
        print(f"{row['id']} {row['file']}:{line} {state}")
    count = len([row for row in rows if not only or row["id"] in only])
    print(f"rows applied: {count - len(failed)} of {count}, {moved} moved")
    if failed:
        print("rows not applied: " + " ".join(failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--joined", type=Path, required=True, help="units whose mutants run, one a line")
    parser.add_argument("--known", type=Path, help="rows that may survive, one id and its reason a line")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--timeout", type=int, default=5400,
                        help="wall-clock seconds before a run is stopped as a time-out, which fails")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="rows run at once")
    parser.add_argument("--only", nargs="*", default=[], help="mutant ids")
    parser.add_argument("--apply-only", action="store_true",
                        help="apply every row, proved and waived ones too, to a copy of its file "
                        "and run no test")
    args = parser.parse_args()

    if not args.table.exists():
        sys.exit(f"{args.table} is missing: no mutants have been drawn")
    rows = read_table(args.table)
    joined = set(args.joined.read_text().split()) if args.joined.exists() else set()
    known = set()
    if args.known and args.known.exists():
        known = {line.split()[0] for line in args.known.read_text().splitlines() if line.strip()}
    commit = table_commit(args.table)
    if args.apply_only:
        return apply_only(rows, args.build, commit, args.only)

    # proved equivalent or waived rows, each with its reason in the README, are not run
    chosen = [row for row in rows
              if row["unit"] in joined and row["state"] not in ("equivalent", "waived")
              and (not args.only or row["id"] in args.only)]
    if not chosen:
        sys.exit("no mutant of a joined unit to run")

    counts = {}
    failed = []
    slots = JobSlots()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, args.build, args.timeout, slots, commit): row
                   for row in chosen}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            state = future.result()
            row["state"] = state
            counts[state] = counts.get(state, 0) + 1
            note = ""
            if state != "killed":
                if row["id"] in known and state == "survived":
                    note = " (known survivor)"
                else:
                    failed.append(row["id"])
            elif row["id"] in known:
                note = " (listed as a known survivor, now killed)"
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {state}{note} "
                  f"in {row['seconds']} s, {row['cpu']:.0f} s of CPU", flush=True)
            write_table(args.table, rows)

    print(", ".join(f"{count} {state}" for state, count in sorted(counts.items())))
    # an unlisted survivor, a mutant that does not build, a time-out or a line that is gone fail
    if failed:
        print("mutants needing attention: " + " ".join(sorted(failed)))
    print(f"mutants: {len(chosen) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
