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

CORE_BUDGET_LABEL = "macro-budget"
CORE_BUDGET_HEADER = ["Memory", "Instance", "Macro", "Count", "Reason"]
OUTSIDE_BUDGET_LABEL = "macro-budget-outside"
OUTSIDE_BUDGET_HEADER = ["Memory", "Instance", "Shape", "Macro", "Count", "Reason"]
SEGMENT = r"[A-Za-z_*][\w*]*(\[(\*|\d+)\])*"
INSTANCE_PATH_PATTERN = re.compile(rf"^{SEGMENT}(\.{SEGMENT})*$")
MACRO_CELL_PATTERN = re.compile(r"^fake\w+$")
REGISTERS = "registers"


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
    flops = []
    enabled = 0
    macros = []
    for number, line in enumerate(read_lines(path), start=1):
        match = INSTANCE_PATTERN.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
        if match["kind"] == "macro":
            macros.append((match["cell"], match["name"]))
        elif not match["cell"].startswith("fake"):
            flops.append(match["name"])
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


def read_list_table(path, label, header):
    """Cells of the list table that follows a label. Every line of the table
    must be an option, a row, a cell or a cell's continuation."""
    lines = read_lines(path)
    starts = [index for index, line in enumerate(lines) if line.strip() == f".. _{label}:"]
    if len(starts) != 1:
        raise ReportError(f"{path}: {len(starts)} labels {label}, expected one")
    index = starts[0] + 1
    while index < len(lines) and not lines[index].strip():
        index += 1
    if index == len(lines) or not lines[index].startswith(".. list-table::"):
        raise ReportError(f"{path}: no list table follows the label {label}")
    rows = []
    for number in range(index + 1, len(lines)):
        line = lines[number]
        if not line.strip():
            continue
        if not line.startswith(" "):
            break
        if re.match(r"^   :[a-z-]+:", line) and not rows:
            continue
        if line.startswith("   * - ") or line.rstrip() == "   * -":
            rows.append([line[6:].strip()])
        elif (line.startswith("     - ") or line.rstrip() == "     -") and rows:
            rows[-1].append(line[6:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] = f"{rows[-1][-1]} {line.strip()}".strip()
        else:
            raise ReportError(f"{path}:{number + 1}: unparsed line in the table {label}: {line!r}")
    if not rows or rows[0] != header:
        raise ReportError(f"{path}: the table {label} has no {', '.join(header)} header")
    for row in rows[1:]:
        if len(row) != len(header):
            raise ReportError(f"{path}: row {row!r} of the table {label} has {len(row)} cells, "
                              f"expected {len(header)}")
    return rows[1:]


def instance_pattern(path, label, instance):
    """An instance or register path, where [*] stands for any index and * for
    any part of a name. It matches the path and everything below it."""
    if not INSTANCE_PATH_PATTERN.match(instance):
        raise ReportError(f"{path}: unparsed instance {instance!r} in the table {label}")
    pattern = re.escape(instance).replace(r"\[\*\]", r"\[\d+\]").replace(r"\*", r"\w*")
    return re.compile(rf"^{pattern}(\.|\[|\$|$)")


def check_total(path, label, total, counts):
    if total is None or total != sum(counts):
        raise ReportError(f"{path}: the total of the table {label} is missing or is not the sum of its rows")


def parse_budget(path):
    """Memories of one core: name, instance pattern, macro cell and count."""
    memories = []
    total = None
    for row in read_list_table(path, CORE_BUDGET_LABEL, CORE_BUDGET_HEADER):
        if not row[3].isdigit():
            raise ReportError(f"{path}: unparsed macro budget row {row!r}")
        if row[0] == "Total":
            total = int(row[3])
            continue
        memories.append((row[0], instance_pattern(path, CORE_BUDGET_LABEL, row[1]), row[2], int(row[3])))
    check_total(path, CORE_BUDGET_LABEL, total, [memory[3] for memory in memories])
    return memories, total


def parse_outside_budget(path):
    """Memories outside the cores, named from the full-size top. A memory in
    registers has the macro "registers" and a count of 0."""
    memories = []
    total = None
    for row in read_list_table(path, OUTSIDE_BUDGET_LABEL, OUTSIDE_BUDGET_HEADER):
        name, instance, shape, cell, count = row[:5]
        if not count.isdigit():
            raise ReportError(f"{path}: unparsed count in the outside budget row {row!r}")
        if name == "Total":
            if instance or shape or cell:
                raise ReportError(f"{path}: unparsed outside budget total {row!r}")
            total = int(count)
            continue
        if not name or not shape:
            raise ReportError(f"{path}: outside budget row {row!r} lacks its memory or shape")
        if cell == REGISTERS:
            if int(count) != 0:
                raise ReportError(f"{path}: outside budget row {row!r} has registers and macros")
        elif not MACRO_CELL_PATTERN.match(cell) or int(count) == 0:
            raise ReportError(f"{path}: unparsed macro in the outside budget row {row!r}")
        memories.append({
            "name": name,
            "instance": instance,
            "pattern": instance_pattern(path, OUTSIDE_BUDGET_LABEL, instance),
            "cell": cell,
            "count": int(count),
        })
    names = [memory["name"] for memory in memories]
    if len(set(names)) != len(names):
        raise ReportError(f"{path}: the outside budget names a memory twice")
    check_total(path, OUTSIDE_BUDGET_LABEL, total, [memory["count"] for memory in memories])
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


def parse_pairs(pairs, option):
    mapping = {}
    for pair in pairs:
        top, _, path = pair.partition("=")
        if not top or not path:
            raise ReportError(f"unparsed {option} {pair!r}, expected TOP=PATH")
        mapping[top] = path
    return mapping


def full_top_names(top, names, unit_paths, wrappers):
    """Names as seen from the full-size top, and the instance that the build
    holds, or None for the whole top. Builds of other units are not checked."""
    if top in unit_paths:
        path = unit_paths[top]
        return [f"{path}.{name}" for name in names], path
    if top in wrappers:
        prefix = f"{wrappers[top]}."
        return [name[len(prefix):] if name.startswith(prefix) else name for name in names], None
    return list(names), None


def under(memory, scope):
    return scope is None or memory["instance"] == scope or memory["instance"].startswith(f"{scope}.")


def check_outside(macros, flops, memories):
    """Each macro must match exactly one memory, a memory in registers must
    hold flops and no macro, and every count must match its budget."""
    counts = collections.Counter()
    flop_counts = collections.Counter()
    failures = []
    for cell, name in macros:
        owners = [memory for memory in memories if memory["pattern"].match(name)]
        if len(owners) != 1:
            failures.append(f"macro {name} ({cell}) belongs to {len(owners)} memories of the outside "
                            f"budget, expected one")
            continue
        counts[owners[0]["name"]] += 1
        if cell != owners[0]["cell"]:
            failures.append(f"{owners[0]['name']}: macro {name} is {cell}, the budget gives "
                            f"{owners[0]['cell']}")
    registers = [memory for memory in memories if memory["cell"] == REGISTERS]
    for name in flops:
        for memory in registers:
            if memory["pattern"].match(name):
                flop_counts[memory["name"]] += 1
    for memory in memories:
        if counts[memory["name"]] != memory["count"]:
            failures.append(f"{memory['name']} has {counts[memory['name']]} macros, the budget gives "
                            f"{memory['count']}")
        if memory["cell"] == REGISTERS and flop_counts[memory["name"]] == 0:
            failures.append(f"{memory['name']}: no flop under {memory['instance']}")
    return counts, flop_counts, failures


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
        f"flops                      {len(flops)}",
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

    unit_paths = parse_pairs(args.unit_path, "--unit-path")
    wrappers = parse_pairs(args.top_wrapper, "--top-wrapper")
    macro_names, scope = full_top_names(args.top, [name for _, name in macros], unit_paths, wrappers)
    macros = list(zip([cell for cell, _ in macros], macro_names))
    flops, _ = full_top_names(args.top, flops, unit_paths, wrappers)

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

    # Memories outside the cores: the whole top, or the part that a unit build holds
    if args.outside_budget and (args.top in unit_paths or args.top in wrappers or args.top == args.cores_top):
        memories, _ = parse_outside_budget(Path(args.outside_budget))
        memories = [memory for memory in memories if under(memory, scope)]
        if scope is None:
            if not args.core_prefix:
                raise ReportError("the whole top is checked against the outside budget without a core prefix")
            _, outside = core_macros(args.top, macros, args.core_top, args.core_prefix)
        else:
            outside = macros
        counts, flop_counts, outside_failures = check_outside(outside, flops, memories)
        failures += outside_failures
        lines.append(f"memories outside the cores against the budget of {args.outside_budget}")
        lines.append(f"  {'memory':<36} {'budget':>9} {'found':>12}")
        for memory in memories:
            if memory["cell"] == REGISTERS:
                found = f"{flop_counts[memory['name']]} flops"
                lines.append(f"  {memory['name']:<36} {REGISTERS:>9} {found:>12}")
            else:
                lines.append(f"  {memory['name']:<36} {memory['count']:>9} {counts[memory['name']]:>12}"
                             f"   {memory['cell']}")
        budget = sum(memory["count"] for memory in memories)
        lines.append(f"  {'total':<36} {budget:>9} {len(outside):>12}")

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
    parser.add_argument("--outside-budget", default="",
                        help="document whose table of memories outside the cores each build must match")
    parser.add_argument("--unit-path", action="append", default=[],
                        help="TOP=PATH: the build TOP is the unit at PATH in the full-size top")
    parser.add_argument("--top-wrapper", action="append", default=[],
                        help="TOP=PATH: the build TOP holds the full-size top at PATH")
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
