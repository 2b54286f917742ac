#!/usr/bin/env python3
# ============================================================================
# flow_summary.py
# Summaries of the synthesis and layout runs
# ============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

BUILDS = {
    "default": "PORTS=8 LANES=128 SLOTS=64 MAX_MEMBERS=64",
    "reduced": "PORTS=2 LANES=32 SLOTS=8 MAX_MEMBERS=8",
}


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


def synthesis_rows(folder, label=""):
    figures = synthesis_figures(folder)
    if "cells" not in figures:
        return [row(f"Synthesis{label}", f"no result (see {folder}/synth.log)")]
    rows = [
        row(f"Cells{label}", str(figures["cells"])),
        row(f"Registers{label}", str(figures["registers"])),
        row(f"Area{label} (um2)", f"{figures['area']:.1f}"),
        row(f"Register-file macros{label}", str(figures["macros"])),
        row(f"Setup{label}, layout estimate", figures["estimate"]),
    ]
    if "ideal" in figures:
        rows.append(row(f"Setup{label}, ideal clock (ps)", figures["ideal"]))
    if "path" in figures:
        rows.append(row(f"Latest path{label} from", figures["path"][0]))
        rows.append(row(f"Latest path{label} to", figures["path"][1]))
    seconds_text = figures["seconds"]
    rows.append(row(f"Synthesis time{label}", f"{seconds_text} s" if seconds_text.isdigit() else "not run"))
    return rows


def split_rows(top, units):
    parts = [(Path(top), 1)]
    for unit in units:
        folder, count = unit.rsplit(":", 1)
        parts.append((Path(folder), int(count)))
    figures = [(folder, count, synthesis_figures(folder)) for folder, count in parts]

    rows = []
    if all("cells" in part for _, _, part in figures):
        for key, label in (("cells", "Cells"), ("registers", "Registers"), ("macros", "Register-file macros")):
            total = sum(count * part[key] for _, count, part in figures)
            rows.append(row(f"{label}, whole", str(total)))
        area = sum(count * part["area"] for _, count, part in figures)
        rows.append(row("Area, whole (um2)", f"{area:.1f}"))
        counted = " + ".join(f"{count} x {folder.name}" for folder, count, _ in figures)
        rows.append(row("Counted as", counted))
    for folder, _, _ in figures:
        rows += synthesis_rows(folder, f", {folder.name}")
    return rows


# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------


def metric(metrics, *names):
    for name in names:
        if name in metrics:
            return metrics[name]
    return None


def layout_rows(folder, reports, logs, results):
    rows = []
    metrics = {}
    for path in sorted(Path(logs).glob("*.json")):
        metrics.update(json.loads(read(path) or "{}"))

    corners = read(Path(reports) / "corners.rpt").splitlines()
    for line in corners[1:]:
        fields = line.split()
        if len(fields) == 5:
            corner, setup_worst, setup_total, hold_worst, hold_total = fields
            rows.append(row(f"Setup {corner} (ps)", f"WNS {setup_worst}, TNS {setup_total}"))
            rows.append(row(f"Hold {corner} (ps)", f"WNS {hold_worst}, TNS {hold_total}"))
    if not corners:
        rows.append(row("Corners", "no report (see layout.log)"))

    drc = metric(metrics, "detailedroute__route__drc_errors", "finish__route__drc_errors")
    rows.append(row("Router DRC violations", "not known" if drc is None else str(drc)))
    nets = dict(line.split() for line in read(Path(reports) / "open_nets.rpt").splitlines() if line.strip())
    if nets:
        rows.append(row("Signal nets without wires", f"{nets['open_nets']} of {nets['signal_nets']}"))
    else:
        rows.append(row("Signal nets without wires", "not known"))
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
    return rows


def check_row(name, folder, passed_text):
    code = read(Path(folder) / "exit_code").strip()
    if code == "":
        return row(name, "not run")
    if code == "0":
        return row(name, passed_text)
    return row(name, f"FAILED (exit {code})")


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
    args = parser.parse_args()

    lines = [row("Build", f"{args.build} ({BUILDS[args.build]})"), row("Clock", "2222 ps (450 MHz)")]
    if args.kind == "synth" and args.unit:
        lines += split_rows(args.folder, args.unit)
    elif args.kind == "synth":
        lines += synthesis_rows(args.folder)
    else:
        folder = Path(args.folder)
        lines += synthesis_rows(folder / "syn")
        lines += layout_rows(folder, args.reports, args.logs, args.results)
        lines.append(check_row("Equivalence, routed", folder / "eqcheck", "equivalent"))
        lines.append(row("Equivalence time", seconds(folder / "eqcheck" / "seconds")))
        lines.append(check_row("Netlist test", folder / "gate_test", "passed"))
        lines.append(check_row("Netlist reset from X", folder / "gate_reset", "passed"))
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
