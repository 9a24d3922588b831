#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from every eligible line of the named unit files, in an order fixed by
the seed. Each drawn line gets the first operator of the fixed list, taken in rotation from the
row's id, that changes it, and its class, control or data path, from the text of the line.
"""

import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test", "state"]

SKIP = re.compile(
    r"^\s*($|//|/\*|\*|`|module\b|endmodule\b|end\b|begin\b|else\s*begin\s*$|endcase\b|"
    r"endfunction\b|function\b|package\b|import\b|localparam\b|parameter\b|typedef\b|"
    r"input\b|output\b|logic\b|genvar\b|\)|\.|[a-z_0-9]+\s*#?\s*\(\s*$)"
)


def invert_condition(text):
    match = re.search(r"\b(if|while)\s*\((.*)\)\s*(begin)?\s*$", text)
    if not match:
        return None
    start, end = match.span(2)
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


def swap_equality(text):
    for old, new in (("==", "!="), ("!=", "==")):
        index = text.find(old)
        if index >= 0 and text[index - 1 : index] not in "=!<>" and text[index + 2 : index + 3] != "=":
            return text[:index] + new + text[index + 2 :]
    return None


def constant_off_by_one(text):
    match = re.search(r"(\d+)'([bdh])([0-9a-fA-F_]+)\b", text)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = (value + 1) % (1 << width) if width > 1 else 1 - value
        literal = f"{width}'{base}" + {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return text[: match.start()] + literal + text[match.end() :]
    match = re.search(r"(?<![\w'])(\d+)(?![\w'])", text)
    if match and "[" not in text[: match.start()][-1:]:
        return text[: match.start()] + str(int(match.group(1)) + 1) + text[match.end() :]
    return None


def swap_and_or(text):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in text:
            return text.replace(old, new, 1)
    match = re.search(r"(?<![&|])([&|])(?![&|=])", text)
    if match and "<=" not in text[match.start() - 1 : match.start() + 1]:
        new = "|" if match.group(1) == "&" else "&"
        return text[: match.start()] + new + text[match.end() :]
    return None


def drop_term(text):
    match = re.search(r"\s*(&&|\|\|)\s*(!?\(?[\w.\[\]']+\)?)", text)
    if not match:
        return None
    return text[: match.start()] + text[match.end() :]


def stuck_signal(text):
    match = re.search(r"^(\s*(assign\s+)?[\w.\[\]]+\s*(<=|=)\s*)(.+);(.*)$", text)
    if not match or match.group(4).strip() in ("'0", "'1"):
        return None
    value = "'1" if match.group(4).strip() in ("'0", "1'b0", "0") else "'0"
    return match.group(1) + value + ";" + match.group(5)


OPERATORS = [
    ("invert_condition", invert_condition),
    ("swap_equality", swap_equality),
    ("constant_off_by_one", constant_off_by_one),
    ("swap_and_or", swap_and_or),
    ("drop_term", drop_term),
    ("stuck_signal", stuck_signal),
]


# names whose signals decide whether, when or where something happens
CONTROL_WORDS = {
    "valid", "ready", "fire", "start", "done", "busy", "active", "enable", "en", "state",
    "pending", "room", "hit", "wake", "grant", "pick", "request", "req", "mask", "ptr",
    "pointer", "level", "credit", "sum", "delta", "live", "dead", "leave", "open", "idle",
    "running", "runnable", "draining", "online", "freed", "named", "forward", "member",
    "complete", "loading", "sent", "dup", "turn", "priority", "known", "masked", "position",
    "limit", "full", "empty", "stop", "stopped", "clear", "pass", "bad", "select", "sel",
    "last", "first", "winner", "host", "rst",
}
ENABLES = {"read", "write", "push", "pop", "load"}
UNIT_BOUNDS = re.compile(r"JOBS|CTX|CONTEXTS|CORES|ENTRIES|SLOTS|SOURCES|CLASSES|PROFILES")
DECISION = re.compile(r"==|!=|>=|<(?!=)|(?<![<=-])>|&&|\|\||^\s*\(?\s*[!|&~]")


def name_words(name):
    return set(name.lower().split("_"))


def line_class(text):
    """control or data, by the rule of the mutant table's README."""
    text = text.strip()
    if re.match(r"(else\s+)?(if|case|unique\s+case|while)\b", text):
        return "control"
    if re.match(r"for\s*\(", text):
        return "control" if UNIT_BOUNDS.search(text) else "data"
    param = re.match(r"localparam\b.*?(\w+)\s*=", text)
    if param:
        return "control" if name_words(param.group(1)) & CONTROL_WORDS else "data"
    assign = re.match(r"(assign\s+)?([\w.\[\]\-+:' ]+?)\s*(\|=|&=|<=|=)(?!=)\s*(.+);", text)
    if not assign:
        if DECISION.search(text):
            return "control"
        names = re.findall(r"(\w+)\s*;", text)
        return "control" if names and name_words(names[-1]) & CONTROL_WORDS else "data"

    # the target field, and the register it belongs to
    target = re.sub(r"\[[^\]]*\]", "", assign.group(2)).strip()
    register = target.split(".")[0]
    field = target.split(".")[-1]
    operator, value = assign.group(3), assign.group(4).strip()
    if name_words(field) & CONTROL_WORDS or field.split("_")[-1] in ENABLES:
        return "control"
    if operator == "<=" and re.search(r"\b\w*" + re.escape(register) + r"\w*\b", value):
        return "control"
    if value in ("1'b0", "1'b1") or operator == "|=" or DECISION.search(value):
        return "control"
    return "data"


def eligible_lines(path):
    """Lines of logic before the assertions, as (number, text)."""
    lines = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.strip().startswith("`ifndef SYNTHESIS"):
            break
        if SKIP.match(text) or '"' in text or "$" in text:
            continue
        if any(operator(text) for _, operator in OPERATORS):
            lines.append((number, text))
    return lines


def read_table(path):
    if not path.exists():
        return []
    rows = []
    for line in path.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--seed", help="seed of the shuf draw")
    parser.add_argument("--tally", action="store_true",
                        help="print the rows of each class and of each state, and draw nothing")
    counts = parser.add_mutually_exclusive_group()
    counts.add_argument("--count", type=int, help="rows to add")
    counts.add_argument("--per-unit", type=int, help="rows to add for each unit")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=SUITE[::TEST]",
                        help="test that should catch a fault of the unit")
    parser.add_argument("--class", dest="only_class", choices=["control", "data"],
                        help="draw only lines of this class")
    parser.add_argument("files", nargs="*", type=Path, help="unit files, rtl/<unit>.sv")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.tally:
        for kind in ("control", "data"):
            states = {}
            for row in rows:
                if row["class"] == kind:
                    states[row["state"]] = states.get(row["state"], 0) + 1
            listed = ", ".join(f"{count} {state}" for state, count in sorted(states.items()))
            print(f"{kind}: {sum(states.values())} rows ({listed})")
        return
    if not args.seed or not (args.count or args.per_unit) or not args.files:
        parser.error("a draw needs --seed, --count or --per-unit, and the unit files")

    tests = dict(item.split("=", 1) for item in args.test)
    taken = {(row["file"], row["line"]) for row in rows}

    candidates = []
    for path in args.files:
        unit = path.stem
        if unit not in tests:
            sys.exit(f"no --test given for unit {unit}")
        for number, text in eligible_lines(path):
            if args.only_class and line_class(text) != args.only_class:
                continue
            if (str(path), str(number)) not in taken:
                candidates.append(f"{unit}\t{path}\t{number}")

    # the draw itself: shuf with a random source fixed by the seed
    with tempfile.NamedTemporaryFile("w") as source:
        source.write((args.seed + "\n") * 65536)
        source.flush()
        drawn = subprocess.run(
            ["shuf", f"--random-source={source.name}"] + (["-n", str(args.count)] if args.count else []),
            input="\n".join(candidates) + "\n", capture_output=True, text=True, check=True,
        ).stdout.splitlines()

    # per unit, the first lines of each unit in the shuffled order
    if args.per_unit:
        taken_per_unit = {}
        kept = []
        for entry in drawn:
            unit = entry.split("\t")[0]
            taken_per_unit[unit] = taken_per_unit.get(unit, 0) + 1
            if taken_per_unit[unit] <= args.per_unit:
                kept.append(entry)
        drawn = kept

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = []
    for entry in drawn:
        unit, file, number = entry.split("\t")
        text = Path(file).read_text().splitlines()[int(number) - 1]
        for offset in range(len(OPERATORS)):
            name, operator = OPERATORS[(next_id + offset) % len(OPERATORS)]
            new = operator(text)
            if new and new != text:
                break
        else:
            continue
        added.append({
            "id": f"M{next_id:03d}", "unit": unit, "file": file, "line": number,
            "old": text.strip(), "new": new.strip(), "class": line_class(text),
            "test": tests[unit], "state": "new",
        })
        next_id += 1

    write_header = not args.table.exists()
    with args.table.open("a") as table:
        if write_header:
            table.write("\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']} {row['class']} {row['file']}:{row['line']}  {row['old']}  ->  "
              f"{row['new']}")

    rows += added
    control = sum(row["class"] == "control" for row in rows)
    print(f"{len(rows)} rows, {control} in control logic and {len(rows) - control} in the data path")


if __name__ == "__main__":
    main()
