#!/usr/bin/env python3
"""Reads the reports of one layout run and checks them against the layout targets."""

import argparse
import re
import sys
from pathlib import Path

SLACK_LINE = re.compile(r"\s(-?\d+\.\d+) \((MET|VIOLATED)\)$")
SECTIONS = ("setup_WC_worst", "setup_WC_violators", "hold_BC_worst", "hold_BC_violators",
           "setup_BC_worst", "hold_WC_worst", "port_slacks", "port_logic", "design_area",
           "cell_usage", "antennas")
PORT_LINE = re.compile(r"port (\S+) (input|output) (\d+) (-?[\d.]+|none)$")
KIND_LINE = re.compile(r"port (\S+) (input|output) (\d+) (register|logic|through|none)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def sections(text, path):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    missing = [name for name in SECTIONS if name not in found]
    if missing:
        raise ReportError(f"{path} has no section {', '.join(missing)}")
    return found


def slacks(lines):
    return [float(match.group(1)) for match in map(SLACK_LINE.search, lines) if match]


def worst_slack(lines, name):
    values = slacks(lines)
    if not values:
        raise ReportError(f"section {name} lists no path")
    return min(values)


def total_negative_slack(lines, name):
    values = slacks(lines)
    if not values and not any("No paths found" in line for line in lines):
        raise ReportError(f"section {name} is neither a path list nor empty")
    return sum(value for value in values if value < 0)


def area(lines):
    for line in lines:
        match = re.search(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization", line)
        if match:
            return float(match.group(1)), float(match.group(2))
    raise ReportError("section design_area has no design area line")


def cell_counts(lines):
    counts = {}
    for line in lines:
        match = re.match(r"\s+(\S.*?)\s+(\d+)\s+[\d.]+$", line)
        if match:
            counts[match.group(1)] = int(match.group(2))
    if "Total" not in counts:
        raise ReportError("section cell_usage has no total")
    return counts


def antenna_violations(lines):
    text = "\n".join(lines)
    nets = re.findall(r"Found (\d+) net violations", text)
    pins = re.findall(r"Found (\d+) pin violations", text)
    if not nets or not pins:
        raise ReportError("section antennas gives no violation counts")
    return int(nets[-1]), int(pins[-1])


def port_slacks(lines):
    ports = [PORT_LINE.match(line) for line in lines if line.strip()]
    if not ports or not all(ports):
        raise ReportError("section port_slacks has a line that does not parse, or no port")
    return len(ports)


def port_logic(lines, count):
    ports = [KIND_LINE.match(line) for line in lines if line.strip()]
    if len(ports) != count or not all(ports):
        raise ReportError("section port_logic has a line that does not parse, or not one line "
                          "for each port of port_slacks")


def run_time(path):
    """wall time in seconds and peak resident memory in GB from /usr/bin/time -v"""
    text = read(path)
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not memory:
        raise ReportError(f"{path} gives no wall time or peak memory")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(memory.group(1)) / 1e6


def drc_violations(path):
    return len(re.findall(r"^\s*violation type:", read(path), re.MULTILINE))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--flow", required=True, type=Path, help="work folder of the flow run")
    parser.add_argument("--time", required=True, type=Path, help="/usr/bin/time -v of the run")
    args = parser.parse_args()

    reports = args.flow / "reports" / "asap7" / args.unit / "base"
    results = args.flow / "results" / "asap7" / args.unit / "base"
    try:
        figures_path = reports / "6_figures.rpt"
        found = sections(read(figures_path), figures_path)
        counts = cell_counts(found["cell_usage"])
        design_area, utilisation = area(found["design_area"])
        antenna_nets, antenna_pins = antenna_violations(found["antennas"])
        ports = port_slacks(found["port_slacks"])
        port_logic(found["port_logic"], ports)
        wall_seconds, peak_gb = run_time(args.time)
        for name in ("6_final.v", "6_final.def", "6_final.gds"):
            if not (results / name).is_file():
                raise ReportError(f"{results / name} is missing")
        figures = {
            "setup_wns_wc_ps": worst_slack(found["setup_WC_worst"], "setup_WC_worst"),
            "setup_tns_wc_ps": total_negative_slack(found["setup_WC_violators"],
                                                    "setup_WC_violators"),
            "hold_wns_bc_ps": worst_slack(found["hold_BC_worst"], "hold_BC_worst"),
            "hold_tns_bc_ps": total_negative_slack(found["hold_BC_violators"],
                                                   "hold_BC_violators"),
            "setup_wns_bc_ps": worst_slack(found["setup_BC_worst"], "setup_BC_worst"),
            "hold_wns_wc_ps": worst_slack(found["hold_WC_worst"], "hold_WC_worst"),
            "cells": counts["Total"] - counts.get("Fill cell", 0) - counts.get("Tap cell", 0)
            - counts.get("Macro", 0),
            "macros": counts.get("Macro", 0),
            "area_um2": design_area,
            "utilisation_pct": utilisation,
            "drc_violations": drc_violations(reports / "5_route_drc.rpt"),
            "antenna_net_violations": antenna_nets,
            "antenna_pin_violations": antenna_pins,
            "port_buses": ports,
            "wall_time_s": round(wall_seconds),
            "peak_memory_gb": round(peak_gb, 1),
        }
    except ReportError as error:
        print(f"pnr {args.unit}: {error}", file=sys.stderr)
        return 1

    lines = [f"unit {args.unit}"] + [f"{name} {value:g}" for name, value in figures.items()]
    (args.flow / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))

    # targets
    misses = [name for name in ("setup_wns_wc_ps", "hold_wns_bc_ps", "setup_wns_bc_ps",
                                "hold_wns_wc_ps") if figures[name] < 0]
    misses += [name for name in ("drc_violations", "antenna_net_violations",
                                 "antenna_pin_violations") if figures[name] > 0]
    if misses:
        print(f"pnr {args.unit}: targets missed: {' '.join(misses)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
