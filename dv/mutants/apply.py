#!/usr/bin/env python3
# Mutant source list

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutant_table import ROOT, TableError, read_table, relative  # noqa: E402


def list_sources(list_path, seen):
    """Return the source files of a file list, following nested -f lists."""
    if list_path in seen:
        return []
    seen.add(list_path)
    words = (ROOT / list_path).read_text().split()
    sources = []
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            index += 1
            sources.extend(list_sources(words[index], seen))
        elif word.startswith(("-", "+")):
            raise TableError(f"{list_path}: option {word} is not handled here")
        else:
            sources.append(word)
        index += 1
    return sources


def main():
    parser = argparse.ArgumentParser(
        description="Write one mutant's changed file and flat file lists of the product and the mutant.")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--id", required=True)
    parser.add_argument("--list", required=True, action="append", help="product file lists, in order")
    parser.add_argument("--source", action="append", default=[], help="further sources, after the lists")
    parser.add_argument("--out", required=True, help="folder for the changed file and the lists")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(ROOT / args.table)}
    if args.id not in rows:
        raise TableError(f"no mutant {args.id} in {args.table}")
    row = rows[args.id]
    out = Path(args.out)
    if not out.is_absolute():
        out = ROOT / out

    # Change the one line, as the mutant runs do
    number = int(row["line"])
    lines = (ROOT / row["file"]).read_text().split("\n")
    if number > len(lines) or lines[number - 1].strip() != row["old"].strip():
        raise TableError(f"{args.id}: {row['file']}:{number} no longer reads {row['old'].strip()!r}")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"].strip()
    changed = out / row["file"]
    changed.parent.mkdir(parents=True, exist_ok=True)
    changed.write_text("\n".join(lines))

    # List the product sources with the changed file in place of its original
    seen = set()
    sources = []
    for list_path in args.list:
        for source in list_sources(list_path, seen):
            if source not in sources:
                sources.append(source)
    sources += [source for source in args.source if source not in sources]
    if row["file"] not in sources:
        raise TableError(f"{args.id}: {row['file']} is in none of {', '.join(args.list)}")
    (out / "product.f").write_text("\n".join(sources) + "\n")
    sources = [relative(changed) if source == row["file"] else source for source in sources]
    (out / "mutant.f").write_text("\n".join(sources) + "\n")
    print(f"mutant {args.id}: {relative(changed)} changed at line {number}, "
          f"lists {relative(out / 'product.f')} and {relative(out / 'mutant.f')}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (TableError, OSError) as error:
        print(f"mutant sources: {error}", file=sys.stderr)
        sys.exit(1)
