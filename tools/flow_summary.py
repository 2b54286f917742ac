#!/usr/bin/env python3
# ============================================================================
# flow_summary.py
# Summaries of the synthesis and layout runs
# ============================================================================

import argparse
import json
import math
import re
import sys
from pathlib import Path

BUILDS = {
    "default": "PORTS=8 LANES=128 SLOTS=64 MAX_MEMBERS=64",
    "reduced": "PORTS=2 LANES=32 SLOTS=8 MAX_MEMBERS=8",
}

CORNERS       = ("WC", "BC")
CORNER_HEADER = ["corner", "setup_wns", "setup_tns", "hold_wns", "hold_tns"]

# Slack part of FLOW-040, for one clock at a given period
ESTIMATE = re.compile(r"the clock of [\d.]+ ps is (?:met with [\d.]+ ps to spare|missed by ([\d.]+) ps)\b")


def read(path):
    try:
        return Path(path).read_text(errors="replace")
    except OSError:
        return ""


def seconds(path):
    text = read(path).strip()
    return f"{int(text)} s" if text.isdigit() else "not run"


def row(name, value):
    return f"{name:<40}{value}"


def failed(name, message):
    return row(name, f"FAILED: {message}")


# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------


def synthesis_figures(folder):
    folder = Path(folder)
    log = read(folder / "synth.log")
    figures = {"seconds": read(folder / "seconds").strip()}

    # FLOW-040 carries the cells, registers, area and the slack by the layout
    # estimate, the figure that gatesyn builds for.
    note = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)", log)
    if note:
        figures["cells"] = int(note.group(1))
        figures["registers"] = int(note.group(2))
        figures["area"] = float(note.group(3))
        figures["estimate"] = note.group(4).strip()
        clock = ESTIMATE.match(figures["estimate"])
        if clock:
            figures["missed"] = float(clock.group(1)) if clock.group(1) else None

    figures["macros"] = 0
    for line in read(folder / "cells.txt").splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2].startswith("fakeregfile"):
            figures["macros"] += int(fields[0])

    results = read(folder / "results.txt")
    worst = re.search(r"^worst slack (\S+)", results, re.M)
    total = re.search(r"^total negative slack (\S+)", results, re.M)
    if worst and total:
        figures["ideal"] = f"WNS {float(worst.group(1)):.1f}, TNS {float(total.group(1)):.1f}"

    path = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?),", log)
    if path:
        figures["path"] = (path.group(1), path.group(2))
    return figures


def synthesis_rows(folder, label="", judge=False):
    figures = synthesis_figures(folder)
    if "cells" not in figures:
        text = f"no result (see {folder}/synth.log)"
        return [row(f"Synthesis{label}", text)], [failed(f"Synthesis{label}", text)]
    rows = [
        row(f"Cells{label}", str(figures["cells"])),
        row(f"Registers{label}", str(figures["registers"])),
        row(f"Area{label} (um2)", f"{figures['area']:.1f}"),
        row(f"Register-file macros{label}", str(figures["macros"])),
        row(f"Setup{label}, layout estimate", figures["estimate"]),
    ]
    failures = []
    if "missed" not in figures:
        failures.append(failed(f"Setup{label}, layout estimate", f"not read in {folder}/synth.log"))
    elif judge and figures["missed"] is not None:
        failures.append(failed(f"Setup{label}, layout estimate", f"misses the clock by {figures['missed']:g} ps"))
    if "ideal" in figures:
        rows.append(row(f"Setup{label}, ideal clock (ps)", figures["ideal"]))
    if "path" in figures:
        rows.append(row(f"Latest path{label} from", figures["path"][0]))
        rows.append(row(f"Latest path{label} to", figures["path"][1]))
    seconds_text = figures["seconds"]
    rows.append(row(f"Synthesis time{label}", f"{seconds_text} s" if seconds_text.isdigit() else "not run"))
    return rows, failures


def split_rows(top, units):
    parts = [(Path(top), 1)]
    for unit in units:
        folder, count = unit.rsplit(":", 1)
        parts.append((Path(folder), int(count)))
    figures = [(folder, count, synthesis_figures(folder)) for folder, count in parts]

    rows = []
    failures = []
    if all("cells" in part for _, _, part in figures):
        for key, label in (("cells", "Cells"), ("registers", "Registers"), ("macros", "Register-file macros")):
            total = sum(count * part[key] for _, count, part in figures)
            rows.append(row(f"{label}, whole", str(total)))
        area = sum(count * part["area"] for _, count, part in figures)
        rows.append(row("Area, whole (um2)", f"{area:.1f}"))
        counted = " + ".join(f"{count} x {folder.name}" for folder, count, _ in figures)
        rows.append(row("Counted as", counted))
    for folder, _, _ in figures:
        part_rows, part_failures = synthesis_rows(folder, f", {folder.name}", judge=True)
        rows += part_rows
        failures += part_failures
    return rows, failures


# ----------------------------------------------------------------------------
# Paths between units
# ----------------------------------------------------------------------------

PATH_LINES = (
    re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$"),
    re.compile(r"^Startpoint (\S+), (rising|falling) edge of \S+$"),
    re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$"),
    re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ -> \S+ \(\S+\) \S+$"),
    # A path that starts at a top-level input
    re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+\s+input delay and latency$"),
    re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ \(port\) \S+$"),
    re.compile(r"^\s+-?[\d.]+\s+arrival at \S+ \(\S+\)$"),
    re.compile(r"^\s+-?[\d.]+\s+required$"),
    re.compile(r"^\s+-?[\d.]+\s+slack \((met|violated)\)$"),
    re.compile(r"^$"),
)


def whole_figures(folder):
    """Worst path through a unit port, or the reasons it is not known."""
    folder = Path(folder)
    errors = []
    text = read(folder / "paths.txt")
    if not text.strip():
        errors.append(f"no timing report ({folder}/paths.txt)")
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("#"):
            continue
        if not any(pattern.match(line) for pattern in PATH_LINES):
            errors.append(f"unparsed line {number} of {folder}/paths.txt: {line.strip()[:80]}")

    figures = {"errors": errors}
    end = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)$", text, re.M)
    start = re.search(r"^Startpoint (\S+), ", text, re.M)
    if end and start:
        figures["slack"] = float(end.group(2))
        figures["start"] = start.group(1)
        figures["end"] = end.group(1)
    elif not errors:
        errors.append(f"no path in {folder}/paths.txt")

    heavy = re.search(r"^max_capacitance: (\d+) nets", read(folder / "heavy.txt"), re.M)
    figures["heavy"] = heavy.group(1) if heavy else None
    if heavy is None:
        errors.append(f"no capacitance check ({folder}/heavy.txt)")
    log = read(folder / "timing.log")
    boundary = re.search(r"^boundary nets (\d+)$", log, re.M)
    crossing = re.search(r"^crossing pins (\d+)$", log, re.M)
    figures["boundary"] = boundary.group(1) if boundary else None
    figures["crossing"] = crossing.group(1) if crossing else None
    if boundary is None or crossing is None or int(crossing.group(1)) == 0:
        errors.append(f"no load pin across a unit port found ({folder}/timing.log)")
    phase = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)$", read(folder / "phase.txt"), re.M)
    figures["phase"] = (float(phase.group(2)), phase.group(1)) if phase else None
    if phase is None:
        errors.append(f"no path from the rotation phase copies ({folder}/phase.txt)")
    figures["seconds"] = read(folder / "seconds").strip()
    peak = read(folder / "peak_kb").strip().splitlines()
    figures["peak"] = peak[-1] if peak and peak[-1].isdigit() else None
    return figures


def whole_rows(folder):
    figures = whole_figures(folder)
    rows = []
    if "slack" in figures:
        slack = figures["slack"]
        verdict = "" if slack >= 0 else " (FAILED)"
        rows.append(row("Between units, worst slack (ps)", f"{slack:+.1f}{verdict}"))
        rows.append(row("Between units, path from", figures["start"]))
        rows.append(row("Between units, path to", figures["end"]))
        if slack < 0:
            figures["errors"].append(f"path between units misses the clock by {-slack:.1f} ps")
    if figures["phase"]:
        rows.append(row("Rotation phase, worst slack (ps)", f"{figures['phase'][0]:+.1f}"))
        rows.append(row("Rotation phase, path to", figures["phase"][1]))
    units = [line.split() for line in read(Path(folder) / "units.txt").splitlines()]
    if units:
        rows.append(row("Units in the whole netlist", ", ".join(f"{count} x {name}" for name, count in units)))
    if figures["boundary"]:
        rows.append(row("Nets at unit ports", figures["boundary"]))
    if figures["crossing"]:
        rows.append(row("Load pins across unit ports", figures["crossing"]))
    if figures["heavy"]:
        rows.append(row("Nets timed as ideal, over cap limit", figures["heavy"]))
    seconds_text = figures["seconds"]
    rows.append(row("Whole netlist timing time", f"{seconds_text} s" if seconds_text.isdigit() else "not run"))
    if figures["peak"]:
        rows.append(row("Whole netlist timing peak memory", f"{int(figures['peak']) / 1e6:.1f} GB"))
    return rows, [failed("Between units", error) for error in figures["errors"]]


# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------


def metric(metrics, *names):
    for name in names:
        if name in metrics:
            return metrics[name]
    return None


def count(value):
    if isinstance(value, bool):
        return None
    if isinstance(value, float) and value.is_integer():
        value = int(value)
    return value if isinstance(value, int) and value >= 0 else None


def number(text):
    try:
        value = float(text)
    except ValueError:
        return None
    return value if math.isfinite(value) else None


def corner_figures(path):
    """Slack per corner, and the reasons the report is not read whole."""
    corners = {}
    errors = []
    lines = read(path).splitlines()
    if not any(line.strip() for line in lines):
        return corners, [f"no report ({path})"]
    if lines[0].split() != CORNER_HEADER:
        errors.append(f"unexpected header in {path}: {lines[0].strip()[:60]}")
    for index, line in enumerate(lines[1:], 2):
        fields = line.split()
        if not fields:
            continue
        values = [number(field) for field in fields[1:]]
        if len(fields) != 5 or None in values:
            errors.append(f"unparsed line {index} of {path}: {line.strip()[:60]}")
        elif fields[0] in corners:
            errors.append(f"corner {fields[0]} twice in {path}")
        else:
            corners[fields[0]] = (fields[1:], values)
    for corner in CORNERS:
        if corner not in corners:
            errors.append(f"no {corner} corner in {path}")
    return corners, errors


def layout_rows(folder, reports, logs, results):
    rows = []
    failures = []

    # Flow metrics
    metrics = {}
    for path in sorted(Path(logs).glob("*.json")):
        try:
            values = json.loads(read(path) or "{}")
        except json.JSONDecodeError:
            values = None
        if isinstance(values, dict):
            metrics.update(values)
        else:
            failures.append(failed("Layout metrics", f"unreadable ({path})"))

    routed = Path(results) / "6_final.v"
    if not routed.is_file() or routed.stat().st_size == 0:
        failures.append(failed("Routed netlist", f"missing ({routed})"))

    # Slack per corner
    corners, errors = corner_figures(Path(reports) / "corners.rpt")
    for corner, (fields, values) in corners.items():
        setup_worst, setup_total, hold_worst, hold_total = fields
        rows.append(row(f"Setup {corner} (ps)", f"WNS {setup_worst}, TNS {setup_total}"))
        rows.append(row(f"Hold {corner} (ps)", f"WNS {hold_worst}, TNS {hold_total}"))
        # A slack that rounds to -0.00 keeps its sign and fails as well
        negative = [value < 0 or text.startswith("-") for text, value in zip(fields, values)]
        for check, worst, total in (("Setup", 0, 1), ("Hold", 2, 3)):
            if negative[worst] or negative[total]:
                failures.append(
                    failed(f"{check} {corner} (ps)", f"negative slack, WNS {fields[worst]}, TNS {fields[total]}"))
    if not corners:
        rows.append(row("Corners", "no report (see layout.log)"))
    failures += [failed("Corners", error) for error in errors]

    # Router DRC and open nets
    drc = metric(metrics, "detailedroute__route__drc_errors", "finish__route__drc_errors")
    rows.append(row("Router DRC violations", "not known" if drc is None else str(drc)))
    if drc is None:
        failures.append(failed("Router DRC violations", f"no count in the flow metrics ({logs}/*.json)"))
    elif count(drc) is None:
        failures.append(failed("Router DRC violations", f"unreadable count {drc!r} in the flow metrics"))
    elif count(drc) > 0:
        failures.append(failed("Router DRC violations", f"{count(drc)} left after detailed routing"))

    nets_path = Path(reports) / "open_nets.rpt"
    nets = {}
    for line in read(nets_path).splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[1].isdigit():
            nets[fields[0]] = int(fields[1])
    if "open_nets" in nets and "signal_nets" in nets:
        rows.append(row("Signal nets without wires", f"{nets['open_nets']} of {nets['signal_nets']}"))
        if nets["open_nets"] > 0:
            failures.append(
                failed("Signal nets without wires", f"{nets['open_nets']} of {nets['signal_nets']} nets are open"))
        elif nets["signal_nets"] == 0:
            failures.append(failed("Signal nets without wires", f"no signal nets counted ({nets_path})"))
    else:
        rows.append(row("Signal nets without wires", "not known"))
        failures.append(failed("Signal nets without wires", f"no count ({nets_path})"))

    # Size and time
    cells = metric(metrics, "finish__design__instance__count__stdcell")
    if cells is not None:
        rows.append(row("Cells after layout", str(cells)))
    area = metric(metrics, "finish__design__instance__area")
    if area is not None:
        rows.append(row("Cell area after layout", f"{area:.0f} um2"))
    die = metric(metrics, "finish__design__die__area")
    if die is not None:
        rows.append(row("Die area", f"{die:.0f} um2"))
    rows.append(row("Layout time", seconds(Path(folder) / "layout_seconds")))
    return rows, failures


def check_row(name, folder, passed_text, passed_line=None):
    folder = Path(folder)
    code = read(folder / "exit_code").strip()
    if code == "":
        return row(name, "not run"), failed(name, f"no result ({folder}/exit_code)")
    if code != "0":
        return row(name, f"FAILED (exit {code})"), failed(name, f"exit {code} ({folder})")
    if passed_line and passed_line not in read(folder / "sim.log"):
        text = f"no {passed_line} in {folder}/sim.log"
        return row(name, f"FAILED ({text})"), failed(name, text)
    return row(name, passed_text), None


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=("synth", "pnr"))
    parser.add_argument("folder")
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--reports")
    parser.add_argument("--logs")
    parser.add_argument("--results")
    parser.add_argument("--unit", action="append", default=[], help="folder:count")
    parser.add_argument("--whole", help="folder of the whole netlist timing")
    args = parser.parse_args()
    if args.kind == "pnr" and None in (args.reports, args.logs, args.results):
        parser.error("pnr needs --reports, --logs and --results")

    lines = [row("Build", f"{args.build} ({BUILDS[args.build]})"), row("Clock", "2222 ps (450 MHz)")]
    failures = []
    if args.kind == "synth" and args.unit:
        rows, failures = split_rows(args.folder, args.unit)
        lines += rows
        if args.whole:
            rows, whole_failures = whole_rows(args.whole)
            lines += rows
            failures += whole_failures
    elif args.kind == "synth":
        rows, failures = synthesis_rows(args.folder, judge=True)
        lines += rows
    else:
        folder = Path(args.folder)
        rows, failures = synthesis_rows(folder / "syn")
        lines += rows
        rows, layout_failures = layout_rows(folder, args.reports, args.logs, args.results)
        lines += rows
        failures += layout_failures

        # Equivalence and netlist simulation
        checks = (
            check_row("Equivalence, routed", folder / "eqcheck", "equivalent"),
            (row("Equivalence time", seconds(folder / "eqcheck" / "seconds")), None),
            check_row("Netlist test", folder / "gate_test", "passed", "TEST PASSED"),
            check_row("Netlist reset from X", folder / "gate_reset", "passed", "TEST PASSED"),
        )
        for check, failure in checks:
            lines.append(check)
            if failure:
                failures.append(failure)
    print("\n".join(lines + failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
