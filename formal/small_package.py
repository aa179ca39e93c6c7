#!/usr/bin/env python3
"""Copy the packages with smaller sizes, for proofs of a scaled job manager.

Each NAME=VALUE replaces the value of one integer localparam, which must be
defined exactly once in the packages of the list. The RTL is never changed.
"""

import argparse
import pathlib
import re
import sys

PACKAGES = ("hnl_pkg.sv", "hnl_ctrl_pkg.sv")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the package copies")
    parser.add_argument("--list", required=True, help="file list to write")
    parser.add_argument("source_list", help="file list of the stripped RTL")
    parser.add_argument("sizes", nargs="+", help="NAME=VALUE")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = pathlib.Path(args.source_list).read_text().split()
    texts = {}
    for name in names:
        if pathlib.Path(name).name in PACKAGES:
            texts[name] = pathlib.Path(name).read_text()
    if len(texts) != len(PACKAGES):
        sys.exit(f"small_package: {args.source_list} does not list {', '.join(PACKAGES)}")

    # Replace each size where it is defined
    for size in args.sizes:
        constant, _, value = size.partition("=")
        if not value.isdigit():
            sys.exit(f"small_package: {size} is not NAME=VALUE")
        pattern = re.compile(rf"(\blocalparam int {constant} = )\d+;")
        found = 0
        for name, text in texts.items():
            texts[name], count = pattern.subn(rf"\g<1>{value};", text)
            found += count
        if found != 1:
            sys.exit(f"small_package: {constant} is defined {found} times in the packages")
        print(f"small_package: {constant} = {value}")

    # Same list, with the copies in place of the packages
    listed = []
    for name in names:
        if name in texts:
            target = out / pathlib.Path(name).name
            target.write_text(texts[name])
            listed.append(str(target.resolve()))
        else:
            listed.append(name)
    pathlib.Path(args.list).write_text("\n".join(listed) + "\n")


if __name__ == "__main__":
    main()
