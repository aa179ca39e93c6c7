#!/usr/bin/env python3
"""Copy RTL files for the proof reader, without each module's closing assertion section."""

import argparse
import pathlib
import re
import sys

SECTION = re.compile(r"^\s*// Assertions\s*$")
END = re.compile(r"^\s*endmodule\b")


def strip(text):
    kept = []
    skipping = False
    removed = 0
    for line in text.splitlines(keepends=True):
        if SECTION.match(line):
            skipping = True
            removed += 1
            continue
        if skipping and END.match(line):
            skipping = False
        if not skipping:
            kept.append(line)
    if skipping:
        raise ValueError("assertion section runs past the last endmodule")
    return "".join(kept), removed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the copies")
    parser.add_argument("--list", required=True, help="file list to write, in the original order")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = []
    for source in args.files:
        path = pathlib.Path(source)
        try:
            text, removed = strip(path.read_text())
        except ValueError as error:
            sys.exit(f"strip_assertions: {source}: {error}")
        target = out / path.name
        target.write_text(text)
        names.append(str(target.resolve()))
        print(f"strip_assertions: {source}: {removed} assertion sections left out")
    pathlib.Path(args.list).write_text("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
