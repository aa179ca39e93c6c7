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
ENABLE_PATTERN = re.compile(r"\$_S?DFFC?E_\w*$")
# Gates that synthesis adds, not the clock gate cells that the design places itself
GATED_PATTERN = re.compile(r"behind the clock gate (?P<gate>clockgate\$\S+)")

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
    enabled = 0
    macros = []
    for number, line in enumerate(read_lines(path), start=1):
        match = INSTANCE_PATTERN.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
        if match["kind"] == "macro":
            macros.append((match["cell"], match["name"]))
        elif not match["cell"].startswith("fake"):
            flops += 1
            enabled += bool(ENABLE_PATTERN.search(match["name"]))
    return flops, enabled, macros


def parse_gating(path):
    """Kept register bits and those behind a gate that synthesis added, from the register record."""
    kept = 0
    gates = set()
    gated = 0
    for number, line in enumerate(body(read_lines(path)), start=1):
        fields = line.split("\t")
        if len(fields) != 6:
            raise ReportError(f"{path}: unparsed line {line!r}")
        if fields[1] != "kept":
            continue
        kept += 1
        match = GATED_PATTERN.search(fields[5])
        if match:
            gated += 1
            gates.add(match["gate"])
    return kept, gated, len(gates)


def parse_budget(path):
    """Rows of the list table that follows the macro budget label."""
    lines = read_lines(path)
    try:
        start = lines.index(".. _macro-budget:")
    except ValueError:
        raise ReportError(f"{path}: no macro budget label") from None
    rows = []
    for line in lines[start + 1:]:
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     -") and rows:
            rows[-1].append(line[6:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] = f"{rows[-1][-1]} {line.strip()}".strip()
        elif line.strip() and not line.startswith(" ") and rows:
            break
    if len(rows) < 3 or rows[0][:4] != ["Memory", "Instance", "Macro", "Count"]:
        raise ReportError(f"{path}: the macro budget table has no Memory, Instance, Macro, Count header")
    memories = []
    total = None
    for row in rows[1:]:
        if len(row) < 4 or not row[3].isdigit():
            raise ReportError(f"{path}: unparsed macro budget row {row!r}")
        if row[0] == "Total":
            total = int(row[3])
            continue
        pattern = re.escape(row[1]).replace(r"\[\*\]", r"\[\d+\]")
        memories.append((row[0], re.compile(rf"^{pattern}(\.|$)"), row[2], int(row[3])))
    if total is None or total != sum(memory[3] for memory in memories):
        raise ReportError(f"{path}: the macro budget total is missing or is not the sum of its rows")
    return memories, total


def core_macros(top, macros, core_top, core_prefix):
    """Macros of each core, named from inside the core."""
    if top == core_top:
        return {"core": list(macros)}, []
    pattern = re.compile(rf"^{re.escape(core_prefix)}\[(\d+)\]\.[^.]+\.")
    cores = collections.defaultdict(list)
    outside = []
    for cell, name in macros:
        match = pattern.match(name)
        if match:
            cores[f"core {match[1]}"].append((cell, name[match.end():]))
        else:
            outside.append((cell, name))
    return dict(sorted(cores.items(), key=lambda item: (len(item[0]), item[0]))), outside


def check_budget(core, macros, memories):
    counts = collections.Counter()
    wrong_cells = collections.Counter()
    failures = []
    for cell, name in macros:
        memory = next((memory for memory in memories if memory[1].match(name)), None)
        if memory is None:
            failures.append(f"{core}: macro {name} ({cell}) belongs to no memory of the budget")
            continue
        counts[memory[0]] += 1
        if cell != memory[2]:
            wrong_cells[(memory[0], cell, memory[2])] += 1
    for (name, cell, expected), count in sorted(wrong_cells.items()):
        failures.append(f"{core}: {name} has {count} {cell}, the budget gives {expected}")
    for name, _, _, budget in memories:
        if counts[name] != budget:
            failures.append(f"{core}: {name} has {counts[name]} macros, the budget gives {budget}")
    return counts, failures


def summarize(args):
    output = Path(args.output_dir)
    failures = []

    cells, period, slack = parse_record(output / "run.json")
    area = parse_single(output / "area.rpt", AREA_PATTERN, "area")
    report_slack = parse_single(output / "worst_slack.rpt", SLACK_PATTERN, "slack")
    checked_paths = parse_timing(output / "timing.rpt")
    estimated_paths = parse_estimate(output / "estimate.rpt")
    flops, enabled, macros = parse_instances(output / "instances.txt")

    lines = [
        f"Synthesis of {args.top} at the slow corner, clock {period} ps",
        "",
        f"cells                      {cells}",
        f"area (um2)                 {area:.1f}",
        f"flops                      {flops}",
        f"  with an enable           {enabled}",
    ]
    if (output / "registers.txt").is_file():
        kept, gated, gates = parse_gating(output / "registers.txt")
        lines += [
            f"  behind added clock gates {gated} of {kept} register bits",
            f"  added clock gates        {gates}",
        ]
    lines.append(f"macros                     {len(macros)}")
    for cell, count in sorted(collections.Counter(cell for cell, _ in macros).items()):
        lines.append(f"  {cell:<24} {count}")

    if args.core_top and args.core_prefix and args.macro_budget:
        memories, total = parse_budget(Path(args.macro_budget))
        cores, outside = core_macros(args.top, macros, args.core_top, args.core_prefix)
        if args.top == args.cores_top and not cores:
            failures.append(f"no macro of a core instance {args.core_prefix}[N] found")
        if args.top == args.core_top or cores:
            lines.append(f"macros per core against the budget of {args.macro_budget}")
            lines.append(f"  {'memory':<24} {'budget':>6} " + " ".join(f"{name:>7}" for name in cores))
            results = {name: check_budget(name, core, memories) for name, core in cores.items()}
            for memory, _, cell, budget in memories:
                found = " ".join(f"{results[name][0][memory]:>7}" for name in cores)
                lines.append(f"  {memory:<24} {budget:>6} {found}   {cell}")
            found = " ".join(f"{len(core):>7}" for core in cores.values())
            lines.append(f"  {'total':<24} {total:>6} {found}")
            if outside:
                lines.append(f"  outside the cores: {len(outside)}")
            for _, core_failures in results.values():
                failures += core_failures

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
    parser.add_argument("--cores-top", default="", help="top that must hold core instances")
    parser.add_argument("--macro-budget", default="",
                        help="document whose macro budget table each core must match")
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
