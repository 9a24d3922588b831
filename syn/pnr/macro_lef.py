#!/usr/bin/env python3
"""Writes copies of memory macro LEFs whose power rails keep the wide-metal spacing from the pins.

Some of the platform's macro LEFs start their M4 supply rails 24 nm from the signal pins on the
pin edge, where M4 wider than 25 nm needs 72 nm. Every wire that reaches such a pin is then a
spacing fault. The copies start those rails 72 nm past the pins, as the platform's
fakeregfile_64x64 already does. Nothing else in a LEF is changed.
"""

import argparse
import re
import sys
from pathlib import Path

WIDE_SPACING = 0.072
RECT = re.compile(r"^(\s*RECT\s+)([\d.]+)(\s+[\d.]+\s+[\d.]+\s+[\d.]+\s*;.*)$")


def pin_blocks(lines):
    """Yields (use, layer, index) for every RECT line inside a PIN."""
    pin = use = layer = None
    for index, line in enumerate(lines):
        words = line.split()
        if not words:
            continue
        if words[0] == "PIN":
            pin, use, layer = words[1], None, None
        elif words[0] == "END" and len(words) > 1 and words[1] == pin:
            pin = None
        elif pin and words[0] == "USE":
            use = words[1]
        elif pin and words[0] == "LAYER":
            layer = words[1]
        elif pin and words[0] == "RECT":
            yield use, layer, index


def fix(text):
    lines = text.splitlines(keepends=True)
    rects = list(pin_blocks(lines))

    # right end of the signal pins on the left edge, per layer
    pin_edge = {}
    for use, layer, index in rects:
        x1, _, x2 = (float(value) for value in lines[index].split()[1:4])
        if use == "SIGNAL" and x1 == 0.0:
            pin_edge[layer] = max(pin_edge.get(layer, 0.0), x2)

    changed = 0
    for use, layer, index in rects:
        if use not in ("POWER", "GROUND") or layer not in pin_edge:
            continue
        match = RECT.match(lines[index].rstrip("\n"))
        start = float(match.group(2))
        limit = round(pin_edge[layer] + WIDE_SPACING, 3)
        if 0.0 < start < limit:
            lines[index] = f"{match.group(1)}{limit:.3f}{match.group(3)}\n"
            changed += 1
    return "".join(lines), changed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("lefs", nargs="+", type=Path)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    for lef in args.lefs:
        text, changed = fix(lef.read_text())
        (args.out / lef.name).write_text(text)
        if changed:
            print(f"{lef.name}: {changed} supply rails moved clear of the pins")
    return 0


if __name__ == "__main__":
    sys.exit(main())
