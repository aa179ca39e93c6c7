#!/usr/bin/env python3
"""Print one line per proof and fail unless every proof passed or is a listed known issue.

A bounded pass counts only when the known issues list it with its reason.
"""

import argparse
import pathlib
import re
import sys


def read_config(path):
    """Mode, depth and engine from the task's own copy of its sby file."""
    mode, depth, engine = None, None, None
    section = None
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            section = match.group(1)
            continue
        if section == "options":
            words = line.split()
            if words[0] == "mode":
                mode = words[1]
            elif words[0] == "depth":
                depth = int(words[1])
        elif section == "engines" and engine is None:
            engine = line
    return mode, depth, engine


def cover_steps(path):
    """The step at which each cover statement was first reached, from the run's log."""
    steps = {}
    if not path.exists():
        return steps
    for line in path.read_text().splitlines():
        match = re.search(r"Reached cover statement in step (\d+) at \S+: (\S+)", line)
        if match:
            name = match.group(2).split(".")[-1]
            steps.setdefault(name, int(match.group(1)))
    return steps


def read_known(path):
    known = {}
    if not path.exists():
        sys.exit(f"formal: {path} is missing")
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder holding one sby work folder per proof")
    parser.add_argument("--known", required=True, help="known issues, one proof a line")
    parser.add_argument("--expect-fail", action="store_true",
                        help="runs on a faulty copy, which pass when their property fails")
    parser.add_argument("tasks", nargs="+")
    args = parser.parse_args()

    known = read_known(pathlib.Path(args.known))
    passed = failed = listed = 0
    for task in args.tasks:
        work = pathlib.Path(args.dir) / task
        status_file = work / "status"
        config_file = work / "config.sby"
        seconds_file = pathlib.Path(args.dir) / f"{task}.seconds"
        status = status_file.read_text().split()[0] if status_file.exists() else "NO-STATUS"
        if config_file.exists():
            mode, depth, engine = read_config(config_file)
        else:
            mode, depth, engine = None, None, None
        seconds = seconds_file.read_text().strip() if seconds_file.exists() else "?"

        # A bounded check passes only up to its depth, only prove mode is
        # unbounded, and a cover run passes when it reached every cover statement
        if mode == "prove":
            reach = f"unbounded, induction depth {depth}" if depth is not None else "unbounded"
        elif mode == "bmc" and depth is not None:
            reach = f"bounded, depth {depth}"
        elif mode == "cover" and depth is not None:
            reach = f"cover, depth {depth}"
            steps = cover_steps(work / "logfile.txt")
            if steps:
                reached = ", ".join(f"{name} at step {step}" for name, step in sorted(
                    steps.items(), key=lambda item: item[1]))
                reach = f"{reach}, {reached}"
        else:
            reach = "mode unknown"
            status = "ERROR" if status == "PASS" else status
        detail = f"{reach}, {engine or 'engine unknown'}, {seconds} s"

        # A fault run must find its counterexample, so only a failed status passes it
        if args.expect_fail:
            if status == "FAIL":
                passed += 1
                print(f"formal {task}: pass, the faulty copy fails as it must ({detail}), "
                      f"trace in {work}/engine_0")
            else:
                failed += 1
                print(f"formal {task}: FAIL, the faulty copy gave {status.lower().replace('-', ' ')} "
                      f"where it must fail ({detail}), see {work}/logfile.txt")
        elif status == "PASS" and mode == "bmc" and task not in known:
            failed += 1
            print(f"formal {task}: FAIL, bounded pass that {args.known} does not list "
                  f"with its reason ({detail})")
        elif status == "PASS":
            passed += 1
            print(f"formal {task}: pass ({detail})")
            if task in known and mode != "bmc":
                print(f"formal {task} passes but is listed as a known issue")
        elif task in known:
            listed += 1
            print(f"formal {task}: known issue, {status.lower().replace('-', ' ')} ({detail}): "
                  f"{known[task]}")
        else:
            failed += 1
            print(f"formal {task}: FAIL, {status.lower().replace('-', ' ')} ({detail}), "
                  f"see {work}/logfile.txt")
    print(f"formal: {passed} passed, {failed} failed, {listed} known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
