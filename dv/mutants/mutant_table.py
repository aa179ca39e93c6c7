# Mutant table access

import csv
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status", "note"]
WAIVER_COLUMNS = ["id", "reason"]


class TableError(Exception):
    pass


def data_lines(path):
    """Return the lines of a table without its comment lines."""
    with open(path, newline="") as handle:
        return [line for line in handle if not line.startswith("#") and line.strip()]


def read_rows(path, columns):
    """Read a comma-separated table whose first data line is its column header."""
    lines = data_lines(path)
    if not lines:
        raise TableError(f"{path}: no column header")
    reader = csv.DictReader(lines)
    if reader.fieldnames != columns:
        raise TableError(f"{path}: columns are {reader.fieldnames}, expected {columns}")
    rows = []
    for number, row in enumerate(reader, start=2):
        if None in row or any(value is None for value in row.values()):
            raise TableError(f"{path}: data line {number} has the wrong number of fields")
        rows.append(row)
    return rows


def read_table(path):
    rows = read_rows(path, COLUMNS)
    seen = set()
    for row in rows:
        if row["id"] in seen:
            raise TableError(f"{path}: mutant {row['id']} appears twice")
        seen.add(row["id"])
        if not row["line"].isdigit():
            raise TableError(f"{path}: mutant {row['id']} has line {row['line']!r}")
        if row["old"] == row["new"]:
            raise TableError(f"{path}: mutant {row['id']} changes nothing")
    return rows


def relative(path):
    """Name a path from the repository root when it lies inside it."""
    resolved = Path(path).resolve()
    try:
        return resolved.relative_to(ROOT).as_posix()
    except ValueError:
        return str(path)
