#!/usr/bin/env python3
"""Checks that every signal between two laid-out units of the top fits in one clock period and is
registered in one of the two units at least."""

import argparse
import re
import sys
from pathlib import Path

INSTANCE_START = re.compile(r"^\s*(kyl_\w+)\s+(#\s*\(|u_\w+\s*\()\s*$")
INSTANCE_NAME = re.compile(r"(u_\w+)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\s*\((.*)\),?\s*$")
ASSIGN = re.compile(r"^\s*assign\s+(\w+)\b.*?=(.*);")
IDENTIFIER = re.compile(r"\b([a-z_]\w*)\b")
PORT_START = re.compile(r"^\s*\.")
CONCATENATION = re.compile(r"^\{(.*)\}$")
SIGNAL = re.compile(r"^([a-z_]\w*)(\s*\[[^\]]*\])*$")
PORT_LINE = re.compile(r"port (\S+) (input|output) (\d+) (-?[\d.]+|none)$")
KIND_LINE = re.compile(r"port (\S+) (input|output) (\d+) (register|logic|through|none)$")
# a port whose path to the unit's registers passes other cells than buffers and inverters
COMBINATIONAL = ("logic", "through")


def top_connections(path):
    """(unit, port, signal) for every port of every instance, and the top's own assigns"""
    connections = []
    assigns = {}
    unit = None
    active = False
    for line in path.read_text().splitlines():
        if unit is None:
            match = INSTANCE_START.match(line)
            if match:
                unit = match.group(1)
                active = match.group(2).startswith("u_")
                continue
            assign = ASSIGN.match(line)
            if assign:
                assigns.setdefault(assign.group(1), set()).update(
                    IDENTIFIER.findall(re.sub(r"\[.*?\]", "", assign.group(2))))
            continue
        if not active:
            active = bool(INSTANCE_NAME.search(line))
            continue
        if re.match(r"^\s*\);", line):
            unit = None
            continue
        match = CONNECTION.match(line)
        if match:
            port, expression = match.groups()
            for name in connected_signals(expression):
                connections.append((unit, port, name))
        elif PORT_START.match(line):
            raise SystemExit(f"boundaries: cannot read the connection '{line.strip()}' of {unit}")
    return connections, assigns


def connected_signals(expression):
    """every signal of a connection: a signal with selects, or a concatenation of such signals"""
    expression = expression.strip()
    if not expression:
        return []
    concatenation = CONCATENATION.match(expression)
    parts = concatenation.group(1).split(",") if concatenation else [expression]
    names = []
    for part in parts:
        match = SIGNAL.match(part.strip())
        if not match:
            raise SystemExit(f"boundaries: cannot resolve the connection ({expression}) to signals")
        names.append(match.group(1))
    return names


def port_slacks(flow, unit):
    """direction, worst setup slack at WC and what lies between the port and the registers, by port"""
    report = flow / unit / "reports" / "asap7" / unit / "base" / "6_figures.rpt"
    if not report.is_file():
        raise SystemExit(f"boundaries: {report} is missing, so {unit} has no port figures")
    slacks = {}
    kinds = {}
    section = None
    for line in report.read_text().splitlines():
        if line.startswith("== "):
            section = line[3:].strip()
            continue
        if section == "port_slacks":
            match = PORT_LINE.match(line)
            if match:
                name, direction, _, slack = match.groups()
                slacks[name] = (direction, None if slack == "none" else float(slack))
        elif section == "port_logic":
            match = KIND_LINE.match(line)
            if match:
                name, _, _, kind = match.groups()
                kinds[name] = kind
    if not slacks:
        raise SystemExit(f"boundaries: {report} has no port_slacks section")
    if not kinds:
        raise SystemExit(f"boundaries: {report} has no port_logic section")
    missing = sorted(set(slacks) - set(kinds))
    if missing:
        raise SystemExit(f"boundaries: {report} has no port_logic line for {', '.join(missing)}")
    return {name: (direction, slack, kinds[name]) for name, (direction, slack) in slacks.items()}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, type=Path, help="RTL of the top")
    parser.add_argument("--flow", required=True, type=Path, help="folder of the layout runs")
    parser.add_argument("--period", required=True, type=float)
    parser.add_argument("--uncertainty", required=True, type=float)
    parser.add_argument("--budget", required=True, type=float,
                        help="port delay outside a unit, in ps")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    connections, assigns = top_connections(args.top)
    units = sorted({unit for unit, _, _ in connections})
    figures = {unit: port_slacks(args.flow, unit) for unit in units}

    drivers = {}
    receivers = {}
    for unit, port, signal in connections:
        if port in ("clk", "rst_n"):
            continue
        if port not in figures[unit]:
            raise SystemExit(f"boundaries: {unit} has no figure for port {port}")
        direction, slack, kind = figures[unit][port]
        side = drivers if direction == "output" else receivers
        side.setdefault(signal, set()).add((unit, port, slack, kind))

    # a signal of the top's own logic is driven by the units that drive its inputs
    for signal, sources in assigns.items():
        for source in sources:
            for driver in drivers.get(source, ()):
                drivers.setdefault(signal, set()).add(driver + ("top logic",))

    # the two internal delays and the top's wire must fit in the period less its uncertainty
    allowed = args.period - args.uncertainty
    inside = allowed - args.budget

    rows = []
    for signal in sorted(receivers):
        for driver in sorted(drivers.get(signal, ())):
            for receiver in sorted(receivers[signal]):
                out_slack, in_slack = driver[2], receiver[2]
                if out_slack is None or in_slack is None:
                    left = None
                else:
                    left = allowed - (inside - out_slack) - (inside - in_slack)
                rows.append((driver[0], driver[1], receiver[0], receiver[1], signal, out_slack,
                             in_slack, left, len(driver) > 4, driver[3], receiver[3]))

    lines = ["driver port receiver port signal out_slack_ps in_slack_ps left_for_wires_ps via "
             "driver_side receiver_side"]
    worst = {}
    for row in rows:
        driver, out_port, receiver, in_port, signal, out_slack, in_slack, left, glue = row[:9]
        lines.append(" ".join(str(value) for value in (
            driver, out_port, receiver, in_port, signal,
            "none" if out_slack is None else f"{out_slack:.1f}",
            "none" if in_slack is None else f"{in_slack:.1f}",
            "none" if left is None else f"{left:.1f}", "top_logic" if glue else "wire",
            row[9], row[10])))
        if left is not None:
            key = (driver, receiver)
            if key not in worst or left < worst[key][7]:
                worst[key] = row
    lines.append("")
    lines.append("worst per pair: driver receiver signal out_slack_ps in_slack_ps left_for_wires_ps")
    for (driver, receiver), row in sorted(worst.items()):
        lines.append(f"pair {driver} {receiver} {row[4]} {row[5]:.1f} {row[6]:.1f} {row[7]:.1f}")
    args.out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines[-len(worst) - 1:]))

    short = [row for row in rows if row[7] is not None and row[7] < 0]
    for row in short:
        print(f"boundaries: {row[0]}.{row[1]} to {row[2]}.{row[3]} ({row[4]}) is "
              f"{-row[7]:.1f} ps over the period", file=sys.stderr)
    unregistered = [row for row in rows if row[9] in COMBINATIONAL and row[10] in COMBINATIONAL]
    for row in unregistered:
        print(f"boundaries: {row[0]}.{row[1]} to {row[2]}.{row[3]} ({row[4]}) passes logic in "
              f"both units ({row[9]}, {row[10]})", file=sys.stderr)
    return 1 if short or unregistered else 0


if __name__ == "__main__":
    sys.exit(main())
