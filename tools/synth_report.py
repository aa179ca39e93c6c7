#!/usr/bin/env python3
"""Synthesis run summary."""

import argparse
import collections
import json
import re
import sys
from pathlib import Path

RESULT_PATTERN = re.compile(
    r"^(?P<cells>\d+) cells, (?P<registers>\d+) of them registers, area [\d.]+; "
    r"the clock of (?P<period>\d+) ps is (?P<verdict>met with|missed by) (?P<slack>\d+) ps"
)
AREA_PATTERN = re.compile(r"^area (?P<area>[\d.]+)$")
SLACK_PATTERN = re.compile(r"^worst slack (?P<slack>-?[\d.]+)$")
ENDPOINT_PATTERN = re.compile(r"^Endpoint (?P<end>\S+), slack (?P<slack>-?[\d.]+)$")
STARTPOINT_PATTERN = re.compile(r"^Startpoint (?P<start>\S+), ")
ESTIMATE_PATTERN = re.compile(
    r"^Path from (?P<start>\S+) to (?P<end>\S+): starts at .*, slack (?P<slack>-?[\d.]+)$"
)
INSTANCE_PATTERN = re.compile(r"^(?P<kind>flop|macro) (?P<cell>\S+) (?P<name>\S+)$")

PATHS_SHOWN = 5


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text().splitlines()


def body(lines):
    return [line for line in lines if line.strip() and not line.startswith("#")]


def parse_record(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    record = json.loads(path.read_text())
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        raise ReportError(f"synthesis ended as {record.get('end')} ({record.get('native')})")
    match = RESULT_PATTERN.match(record.get("native", ""))
    if not match:
        raise ReportError(f"unparsed result line: {record.get('native')!r}")
    slack = int(match["slack"])
    if match["verdict"] == "missed by":
        slack = -slack
    return int(match["cells"]), int(match["period"]), slack


def parse_single(path, pattern, field):
    lines = body(read_lines(path))
    if len(lines) != 1 or not pattern.match(lines[0]):
        raise ReportError(f"{path}: unparsed report {lines!r}")
    return float(pattern.match(lines[0])[field])


def parse_timing(path):
    paths = []
    lines = read_lines(path)
    for index, line in enumerate(lines):
        match = ENDPOINT_PATTERN.match(line)
        if not match:
            continue
        start = STARTPOINT_PATTERN.match(lines[index + 1]) if index + 1 < len(lines) else None
        if not start:
            raise ReportError(f"{path}:{index + 2}: no start point after the end point")
        paths.append((float(match["slack"]), start["start"], match["end"]))
    if not paths:
        raise ReportError(f"{path}: no timed path")
    return sorted(paths)


def parse_estimate(path):
    paths = []
    for line in read_lines(path):
        match = ESTIMATE_PATTERN.match(line)
        if match:
            paths.append((float(match["slack"]), match["start"], match["end"]))
    if not paths:
        raise ReportError(f"{path}: no path in the estimate")
    return sorted(paths)


def parse_instances(path):
    flops = 0
    macros = []
    for number, line in enumerate(read_lines(path), start=1):
        match = INSTANCE_PATTERN.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
        if match["kind"] == "macro":
            macros.append((match["cell"], match["name"]))
        elif not match["cell"].startswith("fake"):
            flops += 1
    return flops, macros


def core_counts(top, macros, core_top, core_prefix):
    if top == core_top:
        return {"core": len(macros)}
    pattern = re.compile(rf"^{re.escape(core_prefix)}\[(\d+)\]\.")
    counts = collections.Counter()
    for _, name in macros:
        match = pattern.match(name)
        counts[f"core {match[1]}" if match else "outside the cores"] += 1
    return dict(sorted(counts.items(), key=lambda item: (len(item[0]), item[0])))


def summarize(args):
    output = Path(args.output_dir)
    failures = []

    cells, period, slack = parse_record(output / "run.json")
    area = parse_single(output / "area.rpt", AREA_PATTERN, "area")
    report_slack = parse_single(output / "worst_slack.rpt", SLACK_PATTERN, "slack")
    checked_paths = parse_timing(output / "timing.rpt")
    estimated_paths = parse_estimate(output / "estimate.rpt")
    flops, macros = parse_instances(output / "instances.txt")

    lines = [
        f"Synthesis of {args.top} at the slow corner, clock {period} ps",
        "",
        f"cells                      {cells}",
        f"area (um2)                 {area:.1f}",
        f"flops                      {flops}",
        f"macros                     {len(macros)}",
    ]
    for cell, count in sorted(collections.Counter(cell for cell, _ in macros).items()):
        lines.append(f"  {cell:<24} {count}")

    per_core = {}
    if args.core_top and args.core_prefix and args.macros_per_core:
        per_core = core_counts(args.top, macros, args.core_top, args.core_prefix)
    cores = {name: count for name, count in per_core.items() if name.startswith("core")}
    if cores:
        lines.append(f"macros per core (expected {args.macros_per_core})")
        for name, count in per_core.items():
            lines.append(f"  {name:<24} {count}")
        for name, count in cores.items():
            if count != args.macros_per_core:
                failures.append(f"{name} has {count} macros, expected {args.macros_per_core}")

    lines += [
        f"setup slack, estimate (ps) {slack}",
        f"setup slack, report (ps)   {report_slack:.1f}",
        "",
        "Worst paths by the estimate of the layout (slack in ps)",
    ]
    lines += [f"  {path[0]:9.1f}  {path[1]} -> {path[2]}" for path in estimated_paths[:PATHS_SHOWN]]
    lines += ["", "Worst paths by the timing report, ideal clock (slack in ps)"]
    lines += [f"  {path[0]:9.1f}  {path[1]} -> {path[2]}" for path in checked_paths[:PATHS_SHOWN]]

    if slack < 0:
        failures.append(f"setup slack is {slack} ps by the estimate of the layout")
    return lines, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--output-dir", required=True)
    parser.add_argument("--core-top", default="")
    parser.add_argument("--core-prefix", default="")
    parser.add_argument("--macros-per-core", type=int, default=0)
    args = parser.parse_args()

    try:
        lines, failures = summarize(args)
    except (ReportError, OSError, ValueError, KeyError) as error:
        lines, failures = [f"Synthesis of {args.top}"], [f"no summary: {error}"]

    lines.append("")
    lines += [f"FAIL: {failure}" for failure in failures] or ["result: pass"]
    text = "\n".join(lines) + "\n"
    Path(args.output_dir, "report.txt").write_text(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
