#!/usr/bin/env python3
"""Layout sign-off summary."""

import argparse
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
            figures[(key, words[1])] = float(words[2])
        else:
            raise ValueError(f"{path}:{number}: unparsed line {line!r}")
    expected = list(SINGLE_FIGURES) + ["die_size"]
    expected += [(key, corner) for key in CORNER_FIGURES for corner in corners]
    missing = [key for key in expected if key not in figures]
    if missing:
        raise ValueError(f"{path}: no figure for {missing}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--figures", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    failures = []
    lines = [f"Layout of {args.top}"]
    try:
        figures = parse(Path(args.figures), args.corners)
    except (OSError, ValueError) as error:
        figures = None
        failures.append(f"no sign-off figures: {error}")

    if figures:
        width, height = figures["die_size"]
        lines += [
            "",
            f"instances                {figures['instances']:.0f}",
            f"cell area (um2)          {figures['cell_area']:.1f}",
            f"core area (um2)          {figures['core_area']:.1f}",
            f"die (um)                 {width:.1f} x {height:.1f}",
            f"routable nets            {figures['routable_nets']:.0f}",
            f"unrouted nets            {figures['unrouted_nets']:.0f}",
            f"router DRC violations    {figures['drc_violations']:.0f}",
        ]
        for corner in args.corners:
            setup = figures[("setup_slack", corner)]
            hold = figures[("hold_slack", corner)]
            lines.append(f"{corner} setup / hold (ps)   {setup:.1f} / {hold:.1f}")
            if setup < 0:
                failures.append(f"setup slack at {corner} is {setup:.1f} ps")
            if hold < 0:
                failures.append(f"hold slack at {corner} is {hold:.1f} ps")

        # A period in other units would make every slack wrong
        if figures["clock_period"] != args.period:
            failures.append(f"clock period reads {figures['clock_period']}, expected {args.period}")
        if figures["unrouted_nets"] > 0:
            failures.append(f"{figures['unrouted_nets']:.0f} nets are not routed")
        if figures["drc_violations"] > 0:
            failures.append(f"{figures['drc_violations']:.0f} router DRC violations")

    lines.append("")
    lines += [f"FAIL: {failure}" for failure in failures] or ["result: pass"]
    text = "\n".join(lines) + "\n"
    Path(args.report).write_text(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
