#!/usr/bin/env python3
# Mutant runs

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import threading
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from mutant_table import ROOT, WAIVER_COLUMNS, TableError, read_rows, read_table, relative  # noqa: E402
from tree_runs import COPIED, child_environment, copy_tree, run_command  # noqa: E402
MAX_WAIVERS = 2
RESULT_COLUMNS = ["id", "unit", "file", "line", "operator", "test", "status", "seconds", "detail"]
TIMEOUT_EXIT = "exit 124"

# The build check compiles the mutated file's smallest file list in both open front ends.
# Warnings never fail it, because the test compile does not stop on them either. A list
# that leaves out the common packages is also tried after the common list.
BUILD_CHECKS = [
    ["verilator", "--lint-only", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
     "lint/verilator.vlt"],
    ["slang", "-q"],
]
COMMON_LIST = "rtl/hnl_common.f"

print_lock = threading.Lock()


class RunError(Exception):
    pass


def say(message):
    with print_lock:
        print(message, flush=True)


def processors():
    return len(os.sched_getaffinity(0))


def job_server():
    """The calling make's job server as a file descriptor, or None without one.

    Only the named pipe of GNU make 4.4 and later is taken. The older form passes
    descriptors that make closes for a command it does not know as recursive.
    """
    for word in os.environ.get("MAKEFLAGS", "").split():
        if word.startswith("--jobserver-auth=fifo:"):
            try:
                return os.open(word.split(":", 1)[1], os.O_RDWR)
            except OSError:
                return None
    return None


class JobSlots:
    """Slots for runs at once, taken from the calling make's job server when there is one.

    This process already holds one slot of the server. Every further run reads
    one byte from it and writes the byte back when it ends. Without a server the
    thread pool alone limits the runs.
    """

    def __init__(self):
        self.server = job_server()
        self.lock = threading.Lock()
        self.held = 1

    def describe(self):
        return "slots of make's job server" if self.server is not None else "slots of their own"

    def take(self):
        if self.server is None:
            return None
        with self.lock:
            if self.held:
                self.held -= 1
                return None
        return os.read(self.server, 1)

    def give(self, token):
        if self.server is not None:
            if token is None:
                with self.lock:
                    self.held += 1
            else:
                os.write(self.server, token)

    def run(self, function, item):
        token = self.take()
        try:
            return function(item)
        finally:
            self.give(token)


def expand_list(folder, list_path, seen=None):
    """Return the source files of a file list, following nested -f lists."""
    seen = set() if seen is None else seen
    if list_path in seen:
        return []
    seen.add(list_path)
    files = []
    for word in (folder / list_path).read_text().split():
        if word.startswith("-f"):
            continue
        if word.endswith(".f"):
            files.extend(expand_list(folder, word, seen))
        elif not word.startswith(("-", "+")):
            files.append(word)
    return files


class Runner:
    def __init__(self, args):
        self.args = args
        self.output = Path(args.output)
        self.snapshot = self.output / "snapshot"
        self.logs = self.output / "logs"
        self.slots = JobSlots()
        self.list_checks = {}
        self.list_lock = threading.Lock()
        self.tests = set()

    # Copy the sources once, so every run sees the same tree
    def take_snapshot(self):
        say(f"mutants: copying {', '.join(COPIED)} to {relative(self.snapshot)}")
        copy_tree(ROOT, self.snapshot)
        self.logs.mkdir(parents=True, exist_ok=True)
        result = subprocess.run(["make", "--no-print-directory", "list-tests", "list-parts"], cwd=self.snapshot,
                                capture_output=True, text=True, env=child_environment())
        if result.returncode != 0:
            raise RunError(f"make list-tests failed in the copy:\n{result.stderr}")
        self.tests = set(result.stdout.split())

    def file_lists(self, source):
        """Sets of file lists that hold the file, the smallest first."""
        common = expand_list(self.snapshot, COMMON_LIST)
        candidates = []
        for path in sorted((self.snapshot / "rtl").rglob("*.f")):
            name = path.relative_to(self.snapshot).as_posix()
            files = expand_list(self.snapshot, name)
            if source not in files:
                continue
            candidates.append((len(files), (name,)))
            if not set(common) <= set(files):
                candidates.append((len(set(common) | set(files)), (COMMON_LIST, name)))
        return [names for _, names in sorted(candidates)]

    def build(self, folder, names, log):
        for check in BUILD_CHECKS:
            command = check + [word for name in names for word in ("-f", name)]
            code, _ = run_command(command, folder, self.args.build_timeout, log)
            if code != 0:
                return False
        return True

    def build_list(self, source, log):
        """The smallest set of file lists that holds the file and builds unchanged."""
        for names in self.file_lists(source):
            label = " ".join(names)
            with self.list_lock:
                if names not in self.list_checks:
                    log_name = "list-" + "+".join(name.replace("/", "_") for name in names) + ".log"
                    with open(self.logs / log_name, "w") as list_log:
                        self.list_checks[names] = self.build(self.snapshot, names, list_log)
                good = self.list_checks[names]
            if good:
                return names
            log.write(f"{label} does not build unchanged, trying the next lists\n")
        return None

    def run_test(self, folder, test, log):
        """Run one test in a copy; return pass, fail or time-out, the seconds and a detail.

        The test stops at its first failure, which is enough for a kill.
        """
        command = ["make", "--no-print-directory", "test", f"TESTS={test}", "JOBS=1", "FIRST_FAILURE=1",
                   f"TEST_TIMEOUT={self.args.timeout}"]
        code, seconds = run_command(command, folder, self.args.timeout + 300, log)
        if code is None:
            return "time-out", seconds, "make stopped at the wall-clock limit"
        result_file = folder / "build" / "infra" / "tests" / f"{test}.result"
        test_log = folder / "build" / "infra" / "tests" / f"{test}.log"
        if test_log.exists():
            log.write(f"--- {test} log\n")
            log.write(test_log.read_text(errors="replace"))
        if not result_file.exists():
            return "error", seconds, f"no result file for {test} (make exit {code})"
        result = result_file.read_text().strip()
        if result == "pass":
            return "pass", seconds, ""
        if result == TIMEOUT_EXIT:
            return "time-out", seconds, "test stopped at the wall-clock limit"
        return "fail", seconds, result

    def baseline(self, test):
        folder = self.output / f"baseline-{test}"
        say(f"baseline {test}: started")
        copy_tree(self.snapshot, folder)
        with open(self.logs / f"baseline-{test}.log", "w") as log:
            outcome, seconds, detail = self.run_test(folder, test, log)
        if not self.args.keep:
            shutil.rmtree(folder)
        say(f"baseline {test}: {outcome} ({seconds:.0f} s)")
        return outcome == "pass", f"{outcome} {detail}".strip()

    def mutant(self, row):
        identifier = row["id"]
        number = int(row["line"])
        source = self.snapshot / row["file"]

        # Refuse a row whose line has changed
        lines = source.read_text().split("\n") if source.exists() else []
        if number < 1 or number > len(lines) or lines[number - 1].strip() != row["old"].strip():
            say(f"mutant {identifier}: line gone ({row['file']}:{number})")
            return "line gone", 0.0, f"{row['file']}:{number} no longer reads {row['old'].strip()!r}"

        folder = self.output / identifier
        say(f"mutant {identifier}: started ({row['file']}:{number} {row['operator']})")
        copy_tree(self.snapshot, folder)
        with open(self.logs / f"{identifier}.log", "w") as log:
            log.write(f"deliberate test bug {identifier} in {row['file']}:{number}\n")
            log.write(f"- {row['old'].strip()}\n+ {row['new'].strip()}\n")

            # Apply the one-line change to the copy
            target = folder / row["file"]
            copied = target.read_text().split("\n")
            indent = copied[number - 1][:len(copied[number - 1]) - len(copied[number - 1].lstrip())]
            copied[number - 1] = indent + row["new"].strip()
            target.write_text("\n".join(copied))

            names = self.build_list(row["file"], log)
            if names is None:
                outcome, seconds, detail = "error", 0.0, "no file list holds the file and builds unchanged"
            elif not self.build(folder, names, log):
                outcome, seconds, detail = "no build", 0.0, f"does not build with {' '.join(names)}"
            else:
                result, seconds, detail = self.run_test(folder, row["test"], log)
                outcome = {"pass": "survived", "fail": "killed", "time-out": "timed out"}.get(result, "error")
        if not self.args.keep:
            shutil.rmtree(folder)
        say(f"mutant {identifier}: {outcome} ({seconds:.0f} s)")
        return outcome, seconds, detail


def read_waivers(path):
    if not path.exists():
        raise RunError(f"{relative(path)} is missing")
    waivers = read_rows(path, WAIVER_COLUMNS)
    if len(waivers) > MAX_WAIVERS:
        raise RunError(f"{relative(path)} holds {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    for waiver in waivers:
        if not waiver["reason"].strip():
            raise RunError(f"{relative(path)}: waiver {waiver['id']} has no reason")
    return {waiver["id"]: waiver["reason"] for waiver in waivers}


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test.")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--waivers", default="dv/mutants/waivers.csv")
    parser.add_argument("--output", default="build/mutants")
    parser.add_argument("--results", default=None, help="results table, OUTPUT/results.csv by default")
    parser.add_argument("--jobs", type=int, default=processors(),
                        help="most runs at once, fewer when make's job server has no free slot")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for one test run")
    parser.add_argument("--build-timeout", type=int, default=600, help="seconds for one build check")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    args = parser.parse_args()
    for name in ("table", "waivers", "output"):
        value = Path(getattr(args, name))
        setattr(args, name, value if value.is_absolute() else ROOT / value)
    results_path = Path(args.results) if args.results else args.output / "results.csv"
    if not results_path.is_absolute():
        results_path = ROOT / results_path

    if not args.table.exists():
        raise RunError(f"{relative(args.table)} is missing")
    rows = read_table(args.table)
    waivers = read_waivers(args.waivers)
    selected = [row for row in rows
                if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)]
    if not selected:
        raise RunError(f"no rows of {relative(args.table)} for units {args.units or 'any'} "
                       f"and ids {args.ids or 'any'}")
    runner = Runner(args)
    say(f"mutants: {len(selected)} rows of {relative(args.table)}, up to {args.jobs} at once "
        f"in {runner.slots.describe()}")
    runner.take_snapshot()
    results = {}

    # Every test must pass unchanged before its mutants count
    tests = sorted({row["test"] for row in selected})
    missing = [test for test in tests if test not in runner.tests]
    for row in selected:
        if row["test"] in missing:
            results[row["id"]] = ("error", 0.0, f"no test {row['test']} in make list-tests or list-parts")
    runnable = [test for test in tests if test not in missing]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = dict(zip(runnable, pool.map(lambda test: runner.slots.run(runner.baseline, test),
                                                 runnable)))
    for row in selected:
        passed, detail = baselines.get(row["test"], (True, ""))
        if not passed:
            results[row["id"]] = ("error", 0.0, f"{row['test']} fails unchanged: {detail}")

    pending = [row for row in selected if row["id"] not in results]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in zip(pending, pool.map(lambda row: runner.slots.run(runner.mutant, row), pending)):
            results[row["id"]] = outcome

    # Write the results and judge them
    results_path.parent.mkdir(parents=True, exist_ok=True)
    with open(results_path, "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(RESULT_COLUMNS)
        for row in selected:
            status, seconds, detail = results[row["id"]]
            writer.writerow([row["id"], row["unit"], row["file"], row["line"], row["operator"], row["test"],
                             status, f"{seconds:.0f}", detail])

    counts = {}
    failures = []
    for row in selected:
        status, _, detail = results[row["id"]]
        counts[status] = counts.get(status, 0) + 1
        where = f"{row['id']} {row['file']}:{row['line']} ({row['operator']}, test {row['test']})"
        if status == "killed":
            continue
        if status == "survived" and row["id"] in waivers:
            say(f"mutants: {where} survived, waived: {waivers[row['id']]}")
            continue
        if status == "survived" and row["status"] == "equivalent":
            say(f"mutants: {where} survived, proved equivalent: {row['note']}")
            continue
        failures.append(f"{where}: {status}{': ' + detail if detail else ''}")

    say(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived, "
        f"{counts.get('no build', 0)} no build, {counts.get('timed out', 0)} timed out")
    if counts.get("line gone", 0) or counts.get("error", 0):
        say(f"mutants: {counts.get('line gone', 0)} line gone, {counts.get('error', 0)} could not run")
    for failure in failures:
        say(f"mutants: {failure}")
    say(f"mutants: results in {relative(results_path)}, logs in {relative(runner.logs)}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RunError, TableError, OSError) as error:
        print(f"mutants: {error}", file=sys.stderr)
        sys.exit(1)
