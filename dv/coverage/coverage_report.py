#!/usr/bin/env python3
"""Line, branch and cover-point report over the merged coverage database."""

import argparse
import fnmatch
import subprocess
import sys
from collections import defaultdict
from pathlib import Path


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="coverage data folder")
    parser.add_argument("--results", type=Path, help="folder of the runs' results and logs, --out if not given")
    parser.add_argument("--run", action="append", default=[], help="expected run name")
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--points", required=True, type=Path, help="listed cover points")
    parser.add_argument("--known-issues", required=True, type=Path)
    parser.add_argument("--limit", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--merge", default="verilator_coverage")
    return parser.parse_args()


def read_database(path):
    """Yield (fields, count) for every record of a coverage data file."""
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        try:
            key, count = line[3:].rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01")[1:]:
                name, value = item.split("\x02", 1)
                fields[name] = value
            yield fields, int(count)
        except ValueError:
            raise SystemExit(f"coverage: cannot parse line {number} of {path}")


def read_exclusions(path):
    """Each line: file pattern | source text, function NAME or * | point kind or * | reason."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 4 or not all(parts):
            raise SystemExit(f"coverage: exclusion {path}:{number} needs a file, a text, a point"
                             " kind and a reason")
        exclusions.append({"file": parts[0], "text": parts[1], "kind": parts[2],
                           "reason": parts[3], "used": 0})
    return exclusions


def function_lines(lines, name):
    """Line numbers from 'function ... NAME(' to its endfunction."""
    inside = False
    found = set()
    for number, text in enumerate(lines, 1):
        words = text.replace("(", " ( ").split()
        if not inside and "function" in words and name in words:
            inside = True
        if inside:
            found.add(number)
            if "endfunction" in words:
                inside = False
    return found


def read_points(path):
    """Each line: cover point name, then the feature of the test plan it belongs to."""
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name, _, feature = line.partition(" ")
        if not feature.strip():
            raise SystemExit(f"coverage: cover point {path}:{number} has no feature")
        points.append((name, feature.strip()))
    return points


def read_known_issues(path):
    known = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def excluded(exclusions, sources, fields):
    for exclusion in exclusions:
        if not fnmatch.fnmatch(fields["f"], exclusion["file"]):
            continue
        if exclusion["kind"] != "*" and exclusion["kind"] != fields.get("o"):
            continue
        lines = sources.get(fields["f"], [])
        if exclusion["text"].startswith("function "):
            if int(fields["l"]) not in function_lines(lines, exclusion["text"].split()[1]):
                continue
        elif exclusion["text"] != "*":
            first = int(fields["l"])
            last = first
            span = fields.get("S", "")
            if "-" in span:
                last = int(span.split("-")[1])
            text = "\n".join(lines[first - 1:last])
            if exclusion["text"] not in text:
                continue
        exclusion["used"] += 1
        return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    args = parse_args()
    failures = []

    # Every run must have passed and left its database
    results = args.results or args.out
    inputs = []
    for run in args.run:
        result_path = results / f"{run}.result"
        data_path = args.out / f"{run}.dat"
        result = result_path.read_text().strip() if result_path.exists() else "no result"
        if result != "pass":
            failures.append(f"run {run}: {result} (log {results / (run + '.log')})")
        if data_path.exists():
            inputs.append(str(data_path))
        else:
            failures.append(f"run {run}: no coverage data {data_path}")
    if not inputs:
        print("coverage: no coverage data at all")
        print("coverage: FAIL")
        return 1

    # Merge with the simulator's own tool
    merged = args.out / "merged.dat"
    print(f"coverage: merging {len(inputs)} databases into {merged}")
    subprocess.run([args.merge, "--write", str(merged)] + inputs, check=True)

    exclusions = read_exclusions(args.exclusions)
    sources = {}
    code = defaultdict(int)
    user = defaultdict(int)
    for fields, count in read_database(merged):
        kind = fields.get("t")
        if kind in ("line", "branch"):
            name = fields["f"]
            if not name.startswith("rtl/"):
                continue
            if name not in sources:
                sources[name] = Path(name).read_text().splitlines() if Path(name).exists() else []
            if excluded(exclusions, sources, fields):
                continue
            # Instances of one module share their source points
            point = (name, kind, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            code[point] = max(code[point], count)
        elif kind == "user":
            module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            user[f"{module}.{fields.get('o', '')}"] += count
        elif kind == "covergroup":
            user[fields.get("h", "")] += count

    # Lines and branches per file
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (name, kind, _, _, _), count in code.items():
        per_file[name][kind][1] += 1
        per_file[name][kind][0] += count > 0
    totals = {"line": [0, 0], "branch": [0, 0]}
    rows = []
    for name in sorted(per_file):
        figures = per_file[name]
        for kind in totals:
            totals[kind][0] += figures[kind][0]
            totals[kind][1] += figures[kind][1]
        rows.append((name, figures))

    report = [f"{'file':44} {'lines':>16} {'branches':>16}"]
    for name, figures in rows:
        line_hit, line_total = figures["line"]
        branch_hit, branch_total = figures["branch"]
        report.append(f"{name:44} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
                      f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    report.append(f"{'total':44} {totals['line'][0]:5}/{totals['line'][1]:<5} {line_figure:5.1f}%"
                  f" {totals['branch'][0]:5}/{totals['branch'][1]:<5} {branch_figure:5.1f}%")

    # Points not hit, for the annotated listing
    missed = [f"{name}:{line} {kind} {comment}"
              for (name, kind, line, _, comment), count in sorted(code.items()) if count == 0]
    (args.out / "missed.txt").write_text("\n".join(missed) + "\n")

    if totals["line"][1] == 0 or totals["branch"][1] == 0:
        failures.append("no line or branch points of the RTL in the data")
    if line_figure < args.limit:
        failures.append(f"line coverage {line_figure:.1f} % is below {args.limit:g} %")
    if branch_figure < args.limit:
        failures.append(f"branch coverage {branch_figure:.1f} % is below {args.limit:g} %")
    for exclusion in exclusions:
        if not exclusion["used"]:
            failures.append(f"exclusion matches no point: {exclusion['file']} | {exclusion['text']}")

    # Listed cover points
    known = read_known_issues(args.known_issues)
    points = read_points(args.points)
    listed = {name for name, _ in points}
    report.append("")
    report.append(f"{'cover point':60} {'hits':>8}  feature")
    unhit_known = 0
    for name, feature in points:
        if name not in user:
            failures.append(f"cover point {name} is not in the data")
            report.append(f"{name:60} {'absent':>8}  {feature}")
            continue
        hits = user[name]
        report.append(f"{name:60} {hits:8}  {feature}")
        if hits == 0:
            if name in known:
                unhit_known += 1
            else:
                failures.append(f"cover point {name} was not hit")
        elif name in known:
            print(f"coverage: {name} is hit but listed as a known issue")
    for name in sorted(set(user) - listed):
        failures.append(f"cover point {name} is in the data but not in {args.points}")
    hit = sum(1 for name, _ in points if user.get(name, 0) > 0)

    report.append("")
    report.append("exclusions (database records, file, text, kind, reason)")
    for exclusion in exclusions:
        report.append(f"{exclusion['used']:6}  {exclusion['file']} | {exclusion['text']} |"
                      f" {exclusion['kind']} | {exclusion['reason']}")

    report.append("")
    report.append(f"line coverage {line_figure:.1f} %, branch coverage {branch_figure:.1f} %"
                  f" (limit {args.limit:g} %)")
    report.append(f"cover points: {hit} of {len(points)} hit, {unhit_known} unhit and listed"
                  " as known issues")
    report.append(f"exclusions: {len(exclusions)} rules, "
                  f"{sum(exclusion['used'] for exclusion in exclusions)} database records")
    text = "\n".join(report)
    (args.out / "report.txt").write_text(text + "\n")
    print(text)

    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: " + ("FAIL" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
