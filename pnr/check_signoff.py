#!/usr/bin/env python3
"""Layout sign-off check of one build, and the table of several."""

import argparse
import json
import sys
from pathlib import Path

SINGLE_FIGURES = (
    "clock_period",
    "instances",
    "cell_area",
    "core_area",
    "routable_nets",
    "unrouted_nets",
    "drc_violations",
)
CORNER_FIGURES = ("setup_slack", "hold_slack")


def parse(path, corners):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key in SINGLE_FIGURES and len(words) == 2:
            figures[key] = float(words[1])
        elif key == "die_size" and len(words) == 3:
            figures[key] = (float(words[1]), float(words[2]))
        elif key in CORNER_FIGURES and len(words) == 3 and words[1] in corners:
            figures[f"{key}_{words[1]}"] = float(words[2])
        else:
            raise ValueError(f"{path}:{number}: unparsed line {line!r}")
    expected = list(SINGLE_FIGURES) + ["die_size"]
    expected += [f"{key}_{corner}" for key in CORNER_FIGURES for corner in corners]
    missing = [key for key in expected if key not in figures]
    if missing:
        raise ValueError(f"{path}: no figure for {missing}")
    return figures


def count_macros(path):
    macros = 0
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split()
        if len(words) != 3 or words[0] not in ("flop", "macro"):
            raise ValueError(f"{path}:{number}: unparsed line {line!r}")
        macros += words[0] == "macro"
    return macros


def check_unit(args):
    failures = []
    figures = {}
    lines = [f"Layout of {args.top}", ""]
    try:
        figures = parse(Path(args.figures), args.corners)
        figures["macros"] = count_macros(Path(args.instances))
    except (OSError, ValueError) as error:
        failures.append(f"no sign-off figures: {error}")

    if "macros" in figures:
        width, height = figures["die_size"]
        lines += [
            f"instances                {figures['instances']:.0f}",
            f"macros                   {figures['macros']}",
            f"cell area (um2)          {figures['cell_area']:.1f}",
            f"core area (um2)          {figures['core_area']:.1f}",
            f"die (um)                 {width:.1f} x {height:.1f}",
            f"routable nets            {figures['routable_nets']:.0f}",
            f"unrouted nets            {figures['unrouted_nets']:.0f}",
            f"router DRC violations    {figures['drc_violations']:.0f}",
        ]
        for corner in args.corners:
            setup = figures[f"setup_slack_{corner}"]
            hold = figures[f"hold_slack_{corner}"]
            lines.append(f"{corner} setup / hold (ps)   {setup:.1f} / {hold:.1f}")
            if setup < 0:
                failures.append(f"setup slack at {corner} is {setup:.1f} ps")
            if hold < 0:
                failures.append(f"hold slack at {corner} is {hold:.1f} ps")

        # Guard the units: a period in ns would make every slack wrong
        if figures["clock_period"] != args.period:
            failures.append(f"clock period reads {figures['clock_period']}, expected {args.period}")
        if figures["unrouted_nets"] > 0:
            failures.append(f"{figures['unrouted_nets']:.0f} nets are not routed")
        if figures["drc_violations"] > 0:
            failures.append(f"{figures['drc_violations']:.0f} router DRC violations")

    lines.append(f"equivalence              {args.equivalence}")
    if args.equivalence != "pass":
        failures.append("the routed netlist was not proved equal to the RTL")

    lines.append("")
    lines += [f"FAIL: {failure}" for failure in failures] or ["result: pass"]
    text = "\n".join(lines) + "\n"
    Path(args.report).write_text(text)
    figures["equivalence"] = args.equivalence
    figures["failures"] = failures
    Path(args.report).with_suffix(".json").write_text(json.dumps(figures, indent=1) + "\n")
    sys.stdout.write(text)
    return 1 if failures else 0


def summarize(args):
    columns = ("build", "cells", "macros", "area um2", "WC setup", "WC hold",
               "BC setup", "BC hold", "unrouted", "DRC", "equivalence", "result")
    rows = []
    failed = False
    for folder in map(Path, args.builds):
        record = folder / "report.json"
        if not record.is_file():
            rows.append((folder.name, *["-"] * 10, "FAIL: no report"))
            failed = True
            continue
        figures = json.loads(record.read_text())
        if "instances" not in figures:
            rows.append((folder.name, *["-"] * 9, figures["equivalence"], "FAIL"))
            failed = True
            continue
        failed |= bool(figures["failures"])
        rows.append((
            folder.name,
            f"{figures['instances']:.0f}",
            str(figures["macros"]),
            f"{figures['cell_area']:.0f}",
            *(f"{figures[key]:.0f}" for key in
              ("setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC")),
            f"{figures['unrouted_nets']:.0f}",
            f"{figures['drc_violations']:.0f}",
            figures["equivalence"],
            "FAIL" if figures["failures"] else "pass",
        ))
    widths = [max(len(str(row[index])) for row in [columns, *rows]) for index in range(len(columns))]
    text = "\n".join("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
                     for row in [columns, *rows]) + "\n"
    Path(args.output).write_text(text)
    sys.stdout.write(text)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    unit = commands.add_parser("unit")
    unit.add_argument("--top", required=True)
    unit.add_argument("--figures", required=True)
    unit.add_argument("--instances", required=True)
    unit.add_argument("--equivalence", choices=("pass", "fail"), required=True)
    unit.add_argument("--report", required=True)
    unit.add_argument("--period", type=float, required=True)
    unit.add_argument("--corners", nargs="+", required=True)
    summary = commands.add_parser("summary")
    summary.add_argument("--output", required=True)
    summary.add_argument("builds", nargs="+")
    args = parser.parse_args()
    return check_unit(args) if args.command == "unit" else summarize(args)


if __name__ == "__main__":
    sys.exit(main())
