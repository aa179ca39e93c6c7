#!/usr/bin/env python3
"""Equivalence of a gate netlist with its RTL reference."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

# Findings of the reference under which an x may take any value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}
# Findings that no job setting covers here
REFUSED_KINDS = {"z", "latch", "async", "init", "stop"}


def reference_kinds(findings):
    kinds = set()
    for line in findings.read_text().splitlines():
        if line.strip():
            kinds.add(line.split()[0])
    return kinds


def quoted(path):
    return "'" + str(path) + "'"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--reference", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", default="")
    parser.add_argument("--work-dir", required=True)
    parser.add_argument("--clock", required=True)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--wall-seconds", type=int, default=3600)
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()

    reference = Path(args.reference).resolve()
    boxes = Path(str(reference) + ".boxes")
    findings = Path(str(reference) + ".findings")
    netlist = Path(args.netlist).resolve()
    work = Path(args.work_dir).resolve()
    inputs = work / "in"

    # Lay the inputs one folder below the working folder, as real files
    print(f"eqcheck {args.top}: preparing {work}", flush=True)
    if work.exists():
        shutil.rmtree(work)
    inputs.mkdir(parents=True)
    for source in (reference, boxes, netlist):
        if not source.is_file():
            print(f"eqcheck {args.top}: {source} is missing")
            return 1
        shutil.copyfile(source, inputs / source.name)
    hints = []
    if args.stages:
        shutil.copytree(Path(args.stages).resolve(), inputs / "stages")
        hints.append("in/stages")

    kinds = reference_kinds(findings)
    refused = sorted(kinds & REFUSED_KINDS)
    if refused:
        print(f"eqcheck {args.top}: the reference has findings of kinds {refused}")
        return 1
    golden_x = "dont_care" if kinds & DONT_CARE_KINDS else "free"

    # Write the job
    job = [
        "input_paths:",
        f"  - [{quoted('in/' + reference.name)}, {quoted('in/' + boxes.name)}]",
        f"  - [{quoted('in/' + netlist.name)}, {quoted('in/' + boxes.name)}]",
        f"verilog_design1_top: {quoted(args.top)}",
        f"verilog_design2_top: {quoted(args.top)}",
        "liberty_files: [" + ", ".join(quoted(Path(lib).resolve()) for lib in args.lib) + "]",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: [{quoted(args.clock)}]",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall_seconds}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    if hints:
        job.append("hints: [" + ", ".join(quoted(hint) for hint in hints) + "]")
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    print(f"eqcheck {args.top}: started", flush=True)
    with open(work / "run.log", "w") as log:
        result = subprocess.run(
            [args.eqcheck, "--config", "job.yaml"], cwd=work, stdout=log, stderr=subprocess.STDOUT
        )
    verdict = {0: "equivalent", 1: "NOT equivalent", 2: "no answer"}.get(
        result.returncode, f"did not run (exit {result.returncode})"
    )
    print(f"eqcheck {args.top}: {verdict}, log in {work / 'run.log'}")
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
