#!/usr/bin/env python3
"""Print one line per proof and fail unless every proof passed or is a listed known issue.

A bounded pass counts only when the known issues list it with its reason. A listed
proof counts as a known issue only when it timed out or gave no answer after its
base case, or its bounded run, reached the depth that the list gives.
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


def reached_depth(path, depth):
    """Steps that the base case or the bounded run checked without a failure, from the run's log.

    None when the log shows no step checked.
    """
    if not path.exists():
        return None
    reached = None
    for line in path.read_text().splitlines():
        if re.search(r"engine_\d+(\.basecase)?: ##\s+[\d:]+\s+Status: passed", line):
            return depth
        if re.search(r"engine_\d+: No output asserted in (\d+) frames", line):
            return depth

        # Smtbmc names the step it starts on, abc bmc3 the frame it finished
        match = re.search(r"engine_\d+(\.basecase)?: ##\s+[\d:]+\s+Checking assertions in step (\d+)", line)
        if match:
            reached = max(reached or 0, int(match.group(2)))
        match = re.search(r"engine_\d+: (\d+) \+ : Var =", line)
        if match:
            reached = max(reached or 0, int(match.group(1)) + 1)
    return reached


def timed_out(path):
    """Whether sby stopped the run at its own time limit.

    A limit that falls in elaboration makes sby stop on an exception without a
    status, so its log line is taken instead.
    """
    if not path.exists():
        return False
    return any(re.search(r"\] Reached TIMEOUT \(\d+ seconds\)", line)
               for line in path.read_text().splitlines())


def read_known(path):
    """Each listed proof's required depth and reason, and the lines that do not parse."""
    known, bad = {}, []
    if not path.exists():
        sys.exit(f"formal: {path} is missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3 or not words[1].isdigit():
            bad.append(f"{path}:{number}: no proof name, depth and reason")
            continue
        known[words[0]] = (int(words[1]), words[2])
    return known, bad


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder holding one sby work folder per proof")
    parser.add_argument("--known", required=True, help="known issues, one proof a line")
    parser.add_argument("--expect-fail", action="store_true",
                        help="runs on a faulty copy, which pass when their property fails")
    parser.add_argument("tasks", nargs="+")
    args = parser.parse_args()

    known, bad = read_known(pathlib.Path(args.known))
    passed = failed = listed = 0
    for message in bad:
        failed += 1
        print(f"formal: FAIL, {message}")
    for task in args.tasks:
        work = pathlib.Path(args.dir) / task
        status_file = work / "status"
        config_file = work / "config.sby"
        seconds_file = pathlib.Path(args.dir) / f"{task}.seconds"
        if not work.is_dir():
            status = "NO-RUN"
        elif status_file.exists():
            status = (status_file.read_text().split() or ["NO-STATUS"])[0]
        elif timed_out(work / "logfile.txt"):
            status = "TIMEOUT"
        else:
            status = "NO-STATUS"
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
        elif status == "PASS" and task in known and (depth is None or known[task][0] > depth):
            failed += 1
            print(f"formal {task}: FAIL, {args.known} gives the depth {known[task][0]}, beyond "
                  f"the run's own depth {depth} ({detail})")
        elif status == "PASS":
            passed += 1
            print(f"formal {task}: pass ({detail})")
            if task in known and mode != "bmc":
                print(f"formal {task} passes but is listed as a known issue")
        elif task in known:
            required, reason = known[task]
            reached = reached_depth(work / "logfile.txt", depth) or 0
            kind = "base case" if mode == "prove" else "bounded run"
            ending = {"TIMEOUT": "timed out", "UNKNOWN": "no answer"}.get(status)

            # Only a time-out or an unknown answer is excused, and only at the listed depth
            if ending is None:
                failed += 1
                outcome = {"FAIL": "the run gave a counterexample", "ERROR": "the run gave an error",
                           "NO-RUN": f"no work folder {work}", "NO-STATUS": "the run gave no status"
                           }.get(status, f"the run gave {status.lower()}")
                print(f"formal {task}: FAIL, {outcome} ({detail}), which {args.known} does not excuse")
            elif mode not in ("prove", "bmc") or depth is None or required > depth:
                failed += 1
                print(f"formal {task}: FAIL, {args.known} gives the depth {required}, which the "
                      f"run's own {mode or 'unknown'} mode and depth {depth} cannot reach ({detail})")
            elif reached < required:
                failed += 1
                print(f"formal {task}: FAIL, {ending} with its {kind} checked to depth {reached}, "
                      f"short of the depth {required} that {args.known} gives ({detail}), "
                      f"see {work}/logfile.txt")
            else:
                listed += 1
                print(f"formal {task}: known issue, {ending} with its {kind} checked to depth "
                      f"{reached}, listed at {required} ({detail}): {reason}")
        else:
            failed += 1
            print(f"formal {task}: FAIL, {status.lower().replace('-', ' ')} ({detail}), "
                  f"see {work}/logfile.txt")
    print(f"formal: {passed} passed, {failed} failed, {listed} known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
