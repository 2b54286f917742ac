#!/usr/bin/env python3
# ============================================================================
# flow_stitch.py
# Whole default netlist from the unit and top runs
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CONNECTION = re.compile(r"\.(\w+)\((.*?)\)\s*(?:,|$)", re.S)
CONSTANT = re.compile(r"^\d+'[bodh]", re.I)


def instances(text, units):
    pattern = re.compile(r"^  (%s)( #\(.*?\))? (\\?\S+)\s*\((.*?)\);" % "|".join(units), re.M | re.S)
    return list(pattern.finditer(text))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="netlist of the top run")
    parser.add_argument("--units", required=True, help="module names of the unit runs")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()

    units = args.units.split()
    text = Path(args.top).read_text()
    found = instances(text, units)
    if not found:
        print(f"no instance of {', '.join(units)} in {args.top}", file=sys.stderr)
        return 1

    # Parameters on the black boxes
    # gatesyn writes the units' parameters on each instance (OUT-019), which
    # a netlist module cannot take. Every port of a kind then shares the
    # netlist of port 0, whose logic differs only in the rotation constants.
    stitched = []
    position = 0
    for match in found:
        if match.group(2):
            stitched.append(text[position : match.start(2)])
            position = match.end(2)
    stitched.append(text[position:])
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / Path(args.top).name).write_text("".join(stitched))

    # Nets at the unit ports
    # A flat net keeps either the name of the top or that of the unit port,
    # so both are listed. The clock is left out.
    names = set()
    counts = {}
    places = []
    for match in found:
        module, instance = match.group(1), match.group(3).lstrip("\\")
        counts[module] = counts.get(module, 0) + 1
        places.append(instance)
        for port, expression in CONNECTION.findall(match.group(4)):
            if port == "clk":
                continue
            names.add(f"{instance}.{port}")
            names.add(f"{instance}.{port}[*]")
            expression = expression.strip()
            if expression.startswith("{"):
                expression = expression[1:-1]
            for part in expression.split(","):
                part = part.strip()
                if part and not CONSTANT.match(part):
                    names.add(part)
    (out / "boundary.txt").write_text("".join(f"{name}\n" for name in sorted(names)))
    (out / "instances.txt").write_text("".join(f"{place}\n" for place in places))

    with open(out / "units.txt", "w") as listing:
        for module in units:
            listing.write(f"{module} {counts.get(module, 0)}\n")
    missing = [module for module in units if module not in counts]
    if missing:
        print(f"no instance of {', '.join(missing)} in {args.top}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
