#!/usr/bin/env python3
"""Line and branch coverage of rtl/ per unit, and the cover points, from one coverage run."""

import argparse
import collections
import re
import sys
from pathlib import Path

LINE_TARGET = 95.0
BRANCH_TARGET = 90.0
UNIT_LINE_TARGET = 90.0

KEY_FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")


class Problem(Exception):
    pass


def parse_key(text):
    fields = dict(KEY_FIELD.findall(text))
    missing = [name for name in ("f", "l", "page", "o") if name not in fields]
    if missing:
        raise Problem(f"coverage point without {missing}: {text!r}")
    return fields


def span_lines(fields):
    span = fields.get("S", fields["l"])
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    """Points of rtl/ summed over instances, by (file, kind, line, column, comment)."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, raw in enumerate(data, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise Problem(f"{path}:{number}: unreadable line {line[:80]!r}")
            fields = parse_key(match.group(1))
            kind = fields["page"].split("/")[0]
            if not fields["f"].startswith("rtl/") or kind not in ("v_line", "v_branch"):
                continue
            key = (fields["f"], kind, int(fields["l"]), fields.get("n", ""), fields["o"])
            entry = points.setdefault(key, [0, set()])
            entry[0] += int(match.group(2))
            entry[1] |= span_lines(fields)
    return points


def read_exclusions(path):
    """[(file, first, last, kind, reason)]; kind is line, both, branch or branch:<name>."""
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(line|both|branch(?::\w+)?)\s+(.+)",
                             text)
        if not match or len(match.group(5).split()) < 3:
            raise Problem(f"{path}:{number}: expected 'rtl/file:line[-line] "
                          f"line|branch[:name]|both reason', got: {text}")
        first = int(match.group(2))
        exclusions.append((match.group(1), first, int(match.group(3) or first), match.group(4),
                           match.group(5)))
    return exclusions


def excluded_by(exclusions, file, line, kind, comment=None):
    for index, (efile, first, last, ekind, _) in enumerate(exclusions):
        if efile != file or not first <= line <= last:
            continue
        if ekind == "both" or ekind == kind or (kind == "branch" and ekind == f"branch:{comment}"):
            return index
    return None


def unit_figures(points, exclusions):
    """Per file: line and branch counts, with and without the exclusions. An excluded point that
    was hit counts as hit, and is reported, because its reason cannot hold."""
    units = collections.defaultdict(lambda: collections.Counter())
    line_points = collections.defaultdict(lambda: collections.defaultdict(list))
    used = collections.Counter()
    contradicted = []
    unhit = []
    for (file, kind, line, column, comment), (count, lines) in sorted(points.items()):
        if kind == "v_branch":
            index = excluded_by(exclusions, file, line, "branch", comment)
            if index is not None:
                used[index] += 1
                if count:
                    contradicted.append(f"{file}:{line} branch {comment}")
                else:
                    units[file]["branches excluded"] += 1
                    continue
            units[file]["branches"] += 1
            units[file]["branches hit"] += count > 0
            if not count:
                unhit.append(f"{file}:{line} branch {comment}")
        else:
            for number in lines:
                line_points[file][number].append(count)
    for file, lines in line_points.items():
        for number, counts in sorted(lines.items()):
            # lcov's rule: a line is hit when any block that holds it ran
            hit = any(counts)
            index = excluded_by(exclusions, file, number, "line")
            if index is not None:
                used[index] += 1
                if hit:
                    contradicted.append(f"{file}:{number} line")
                else:
                    units[file]["lines excluded"] += 1
                    continue
            units[file]["lines"] += 1
            units[file]["lines hit"] += hit
            if not hit:
                unhit.append(f"{file}:{number} line")
    return units, used, unhit, contradicted


def read_hits(results):
    hits = collections.defaultdict(set)
    files = sorted(p for p in Path(results).rglob("cover_points.txt") if "models" not in p.parts)
    for path in files:
        suite = path.relative_to(results).parts[0]
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            test, tab, point = raw.partition("\t")
            if not tab:
                raise Problem(f"{path}:{number}: unreadable cover point line {raw!r}")
            hits[point].add(f"{suite}::{test.rsplit('.', 1)[-1]}")
    return hits, files


def read_cover_points(path):
    points = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) != 3 or not all(parts):
            raise Problem(f"{path}:{number}: expected 'group | point | recorded names', got {text}")
        group, point, names = parts
        if " & " in names:
            needed = [names.split(" & ")]
        else:
            needed = [[name] for name in names.split(" / ")]
        points.append((group, point, needed))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def table(header, rows):
    out = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        out.append(f"   * - {row[0]}")
        out += [f"     - {cell}" for cell in row[1:]]
    return out + [""]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, type=Path)
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path)
    parser.add_argument("--cover-points", required=True, type=Path)
    parser.add_argument("--suites", required=True)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    failures = []
    try:
        points = read_points(args.data)
        exclusions = read_exclusions(args.exclusions)
        cover_points = read_cover_points(args.cover_points)
        hits, hit_files = read_hits(args.results)
    except (OSError, Problem) as error:
        sys.exit(f"coverage: {error}")
    if not points:
        sys.exit(f"coverage: no point of rtl/ in {args.data}")

    for results in sorted(args.results.rglob("results.xml")):
        if "models" not in results.parts and not (results.parent / "coverage.dat").exists():
            failures.append(f"no coverage data beside {results}")
    units, used, unhit, contradicted = unit_figures(points, exclusions)
    failures += [f"excluded point was hit: {where}" for where in contradicted]
    lines = ["Coverage", "========", "",
             f"Suites: {args.suites}. Written by dv/coverage/coverage_table.py from "
             f"{args.data.name}.", ""]

    rows = []
    total = collections.Counter()
    for file in sorted(units):
        unit = units[file]
        total.update(unit)
        line_share = percent(unit["lines hit"], unit["lines"])
        branch_share = percent(unit["branches hit"], unit["branches"])
        rows.append([f"``{Path(file).stem}``", f"{unit['lines hit']} / {unit['lines']}",
                     f"{line_share:.1f}" if unit["lines"] else "none",
                     f"{unit['branches hit']} / {unit['branches']}",
                     f"{branch_share:.1f}" if unit["branches"] else "none",
                     f"{unit['lines excluded']} / {unit['branches excluded']}"])
        if unit["lines"] and line_share < UNIT_LINE_TARGET:
            failures.append(f"{file}: {line_share:.1f} % of lines, target {UNIT_LINE_TARGET}")
    line_total = percent(total["lines hit"], total["lines"])
    branch_total = percent(total["branches hit"], total["branches"])
    rows.append(["all of rtl/", f"{total['lines hit']} / {total['lines']}", f"{line_total:.1f}",
                 f"{total['branches hit']} / {total['branches']}", f"{branch_total:.1f}",
                 f"{total['lines excluded']} / {total['branches excluded']}"])
    if line_total < LINE_TARGET:
        failures.append(f"rtl/: {line_total:.1f} % of lines, target {LINE_TARGET}")
    if branch_total < BRANCH_TARGET:
        failures.append(f"rtl/: {branch_total:.1f} % of branches, target {BRANCH_TARGET}")
    raw_lines = percent(total["lines hit"], total["lines"] + total["lines excluded"])
    raw_branches = percent(total["branches hit"], total["branches"] + total["branches excluded"])
    lines += table(["Unit", "Lines hit", "%", "Branches hit", "%", "Excluded lines / branches"],
                   rows)
    lines += [f"Without the exclusions: {raw_lines:.1f} % of lines and {raw_branches:.1f} % of "
              f"branches. Targets: {LINE_TARGET} % of lines and {BRANCH_TARGET} % of branches over "
              f"rtl/, {UNIT_LINE_TARGET} % of lines in every unit.", ""]

    rows = []
    for index, (file, first, last, kind, reason) in enumerate(exclusions):
        where = f"{file}:{first}" + (f"-{last}" if last != first else "")
        rows.append([f"``{where}``", kind, str(used[index]), reason])
        if not used[index]:
            failures.append(f"exclusion {where} matches no point")
    if rows:
        lines += ["Exclusions", "----------", ""]
        lines += table(["Lines", "Kind", "Points", "Reason"], rows)

    rows = []
    reached = 0
    for group, point, needed in cover_points:
        found = None
        for names in needed:
            if all(hits.get(name) for name in names):
                found = sorted(set().union(*(hits[name] for name in names)))
                break
        if found:
            reached += 1
            shown = ", ".join(f"``{t}``" for t in found[:2]) + \
                (f" and {len(found) - 2} more" if len(found) > 2 else "")
        else:
            shown = "not hit"
            failures.append(f"cover point not hit: {group}, {point}")
        rows.append([group, point, shown])
    lines += ["Cover points", "------------", "",
              f"{reached} of {len(cover_points)} hit, from {len(hit_files)} simulations that "
              f"recorded points.", ""]
    lines += table(["Group", "Cover point", "Hit by"], rows)

    lines += ["Verdict", "-------", ""]
    lines += [f"* {failure}" for failure in failures] or ["All figures meet their targets."]
    args.out.write_text("\n".join(lines) + "\n")
    (args.out.parent / "unhit.txt").write_text("\n".join(unhit) + "\n")

    print(f"coverage: lines {line_total:.1f} %, branches {branch_total:.1f} % over rtl/ "
          f"({raw_lines:.1f} % and {raw_branches:.1f} % without exclusions)")
    lowest = min((percent(u["lines hit"], u["lines"]), f) for f, u in units.items() if u["lines"])
    print(f"coverage: lowest unit {lowest[1]} at {lowest[0]:.1f} % of lines")
    print(f"coverage: cover points {reached} of {len(cover_points)} hit")
    print(f"coverage: table in {args.out}, unhit points in {args.out.parent / 'unhit.txt'}")
    for failure in failures:
        print(f"coverage: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
