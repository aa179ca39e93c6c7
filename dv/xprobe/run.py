#!/usr/bin/env python3
# Planted unknowns

import argparse
import csv
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))
from tree_runs import copy_tree, run_command  # noqa: E402

COLUMNS = ["id", "test", "options", "file", "old", "new", "log", "check", "note"]
ERROR_LINE = re.compile(r"^(ERROR|FATAL|%Error)\b")


class ProbeError(Exception):
    pass


def say(message):
    print(message, flush=True)


def read_table(path):
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#") and line.strip()]
    reader = csv.DictReader(lines)
    if reader.fieldnames != COLUMNS:
        raise ProbeError(f"{path}: columns are {reader.fieldnames}, expected {COLUMNS}")
    rows = list(reader)
    for row in rows:
        if None in row or any(value is None for value in row.values()):
            raise ProbeError(f"{path}: row {row.get('id')} has the wrong number of fields")
        if row["old"] == row["new"]:
            raise ProbeError(f"{path}: row {row['id']} changes nothing")
        re.compile(row["check"])
    if len({row["id"] for row in rows}) != len(rows):
        raise ProbeError(f"{path}: an id appears twice")
    return rows


def plant(tree, row):
    """Replace the row's old text, which must occur exactly once in its file."""
    path = tree / row["file"]
    text = path.read_text()
    count = text.count(row["old"])
    if count != 1:
        raise ProbeError(f"{row['file']} holds {row['old'].strip()!r} {count} times, expected once")
    path.write_text(text.replace(row["old"], row["new"]))


def first_error(log):
    if not log.exists():
        return None
    with open(log, errors="replace") as handle:
        for line in handle:
            if ERROR_LINE.match(line):
                return line.rstrip()
    return None


def run_probe(row, out, limit):
    """Run one planted unknown; return (caught, detail)."""
    tree = out / row["id"]
    copy_tree(ROOT, tree)
    plant(tree, row)
    command = ["make", "test", f"TESTS={row['test']}", "JOBS=1"] + row["options"].split()
    with open(out / f"{row['id']}.log", "w") as log:
        code, seconds = run_command(command, tree, limit, log)
    if code is None:
        return False, f"timed out after {limit} s"
    if code == 0:
        return False, f"the test passed ({seconds:.0f} s)"
    line = first_error(tree / row["log"])
    if line is None:
        return False, f"the test failed with no error line in {row['log']} ({seconds:.0f} s)"
    if not re.search(row["check"], line):
        return False, f"the first error is another check: {line} ({seconds:.0f} s)"
    return True, f"{line} ({seconds:.0f} s)"


def check_record_reader(out):
    """The top-level checker must refuse a record field that holds an unknown digit."""
    sys.path.insert(0, str(ROOT / "dv" / "top"))
    import check_top_case  # noqa: E402

    clean = ["REG 120 ID 0000 484e4c10 0", "MEM 200 job0 1000 4 0a0b0c0d",
             "SLOT 300 0 1 start 00000007", "END 400"]
    planted = {
        "register data": "REG 120 ID 0000 484exc10 0",
        "register response": "REG 120 ID 0000 484e4c10 x",
        "memory dump": "MEM 200 job0 1000 4 0a0bxx0d",
        "slot tag": "SLOT 300 0 1 start 0000000z",
        "call cycle": "CALL 10 x 30 0 1 00000007 0 1 25",
    }
    path = out / "observed_check.txt"
    path.write_text("\n".join(clean) + "\n")
    check_top_case.Observed(str(path))
    missed = []
    for name, line in planted.items():
        path.write_text("\n".join(clean + [line]) + "\n")
        try:
            check_top_case.Observed(str(path))
            missed.append(name)
        except ValueError:
            pass
    return missed


def main():
    parser = argparse.ArgumentParser(description="Run each planted unknown on a copy; its check must fail.")
    parser.add_argument("--table", default="dv/xprobe/probes.csv")
    parser.add_argument("--out", default="build/xprobe")
    parser.add_argument("--ids", nargs="*", help="rows to run, every row by default")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a row may take")
    args = parser.parse_args()

    rows = read_table(ROOT / args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
        if not rows:
            raise ProbeError(f"no row of {args.table} is named {' '.join(args.ids)}")
    out = Path(args.out)
    if not out.is_absolute():
        out = ROOT / out
    out.mkdir(parents=True, exist_ok=True)
    failed = 0

    # Record reader of the top-level checker
    say("xprobe: record reader, unknown digits in each kind of field")
    missed = check_record_reader(out)
    if missed:
        failed += 1
        say(f"xprobe record reader: FAIL, read without complaint: {', '.join(missed)}")
    else:
        say("xprobe record reader: pass, every planted digit refused")

    # Planted unknowns, one copy each
    for row in rows:
        say(f"xprobe {row['id']}: X on the {row['note']} ({row['file']}), test {row['test']}")
        caught, detail = run_probe(row, out, args.timeout)
        if caught:
            say(f"xprobe {row['id']}: caught: {detail}")
        else:
            failed += 1
            say(f"xprobe {row['id']}: FAIL, {detail}; log {out / (row['id'] + '.log')}")

    total = len(rows) + 1
    say(f"xprobe: {total - failed} of {total} caught at their checks")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ProbeError, OSError, re.error) as error:
        print(f"xprobe: {error}", file=sys.stderr)
        sys.exit(1)
